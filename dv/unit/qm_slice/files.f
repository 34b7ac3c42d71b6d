rtl/dtm_pkg.sv
rtl/dtm_ram_1r1w.sv
rtl/dtm_fifo.sv
rtl/dtm_rr_arb.sv
rtl/dtm_desc_pool.sv
rtl/dtm_qm_enq_arb.sv
rtl/dtm_qm_prefetch.sv
rtl/dtm_qm_slice.sv
dv/unit/qm_slice/tb_qm_slice.sv
dv/formal/qm_slice/fv_qm_slice_bind.sv
