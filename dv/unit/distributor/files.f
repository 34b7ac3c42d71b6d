rtl/dtm_pkg.sv
rtl/dtm_ram_1r1w.sv
rtl/dtm_fifo.sv
rtl/dtm_rr_arb.sv
rtl/dtm_distributor_bank.sv
rtl/dtm_distributor.sv
dv/unit/distributor/tb_distributor.sv
