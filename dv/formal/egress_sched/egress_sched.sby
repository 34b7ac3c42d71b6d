[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I. dtm_pkg.sv dtm_egress_shaper.sv dtm_egress_sched.sv fv_egress_sched.sv --top fv_egress_sched
prep -top fv_egress_sched

[files]
../../../rtl/dtm_pkg.sv
../../../rtl/dtm_types.svh
../../../rtl/dtm_egress_shaper.sv
../../../rtl/dtm_egress_sched.sv
fv_egress_sched.sv
