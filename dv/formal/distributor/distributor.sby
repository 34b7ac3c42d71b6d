[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I. dtm_pkg.sv dtm_ram_1r1w.sv dtm_fifo.sv dtm_distributor_bank.sv dtm_distributor.sv fv_distributor.sv --top fv_distributor
prep -top fv_distributor

[files]
../../../rtl/dtm_pkg.sv
../../../rtl/dtm_types.svh
../../../rtl/dtm_ram_1r1w.sv
../../../rtl/dtm_fifo.sv
../../../rtl/dtm_distributor_bank.sv
../../../rtl/dtm_distributor.sv
fv_distributor.sv
