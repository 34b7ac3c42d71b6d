[options]
mode cover
depth 18

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -I. dtm_pkg.sv dtm_ram_1r1w.sv dtm_fifo.sv dtm_rr_arb.sv dtm_desc_pool.sv dtm_qm_enq_arb.sv dtm_qm_prefetch.sv dtm_qm_slice.sv fv_qm_slice.sv --top fv_qm_slice
prep -top fv_qm_slice

[files]
../../../rtl/dtm_pkg.sv
../../../rtl/dtm_types.svh
../../../rtl/dtm_ram_1r1w.sv
../../../rtl/dtm_fifo.sv
../../../rtl/dtm_rr_arb.sv
../../../rtl/dtm_desc_pool.sv
../../../rtl/dtm_qm_enq_arb.sv
../../../rtl/dtm_qm_prefetch.sv
../../../rtl/dtm_qm_slice.sv
fv_qm_slice.sv
