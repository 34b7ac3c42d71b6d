rtl/dtm_pkg.sv
rtl/dtm_ram_1r1w.sv
rtl/dtm_fifo.sv
rtl/dtm_rr_arb.sv
rtl/dtm_read_sched.sv
dv/unit/read_sched/tb_read_sched.sv
