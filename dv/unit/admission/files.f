rtl/dtm_pkg.sv
rtl/dtm_ram_1r1w.sv
rtl/dtm_fifo.sv
rtl/dtm_rr_arb.sv
rtl/dtm_admission_counters.sv
rtl/dtm_admission_decider.sv
rtl/dtm_admission_wred.sv
rtl/dtm_admission_xoff.sv
rtl/dtm_admission.sv
dv/unit/admission/tb_admission.sv
+incdir+dv/unit/admission
