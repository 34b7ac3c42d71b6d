+incdir+dv/tb
dv/tb/dtm_tb_pkg.sv
dv/tb/dtm_src_bfm.sv
dv/tb/dtm_mac_bfm.sv
dv/tb/dtm_axil_bfm.sv
dv/tb/dtm_tb.sv
dv/tb/dtm_regs_dpi.c
