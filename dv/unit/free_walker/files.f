rtl/dtm_pkg.sv
rtl/dtm_ram_1r1w.sv
rtl/dtm_fifo.sv
rtl/dtm_rr_arb.sv
rtl/dtm_free_walker.sv
rtl/dtm_link_memory.sv
dv/unit/free_walker/tb_free_walker.sv
