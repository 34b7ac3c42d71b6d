rtl/dtm_pkg.sv
rtl/dtm_ram_1r1w.sv
rtl/dtm_fifo.sv
rtl/dtm_rr_arb.sv
rtl/dtm_mc_refcount.sv
dv/unit/mc_refcount/tb_mc_refcount.sv
