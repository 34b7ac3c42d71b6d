-f rtl/dtm_full.f
rtl/dtm_top_reduced.sv
