[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFV_DEADLINE -I. dtm_pkg.sv dtm_rr_arb.sv dtm_read_sched.sv fv_read_sched.sv --top fv_read_sched
prep -top fv_read_sched

[files]
../../../rtl/dtm_pkg.sv
../../../rtl/dtm_types.svh
../../../rtl/dtm_rr_arb.sv
../../../rtl/dtm_read_sched.sv
fv_read_sched.sv
