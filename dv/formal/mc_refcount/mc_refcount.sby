[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -I. dtm_pkg.sv dtm_ram_1r1w.sv dtm_fifo.sv dtm_rr_arb.sv dtm_mc_refcount.sv fv_mc_refcount.sv --top fv_mc_refcount
prep -top fv_mc_refcount

[files]
../../../rtl/dtm_pkg.sv
../../../rtl/dtm_types.svh
../../../rtl/dtm_ram_1r1w.sv
../../../rtl/dtm_fifo.sv
../../../rtl/dtm_rr_arb.sv
../../../rtl/dtm_mc_refcount.sv
fv_mc_refcount.sv
