+incdir+rtl
rtl/dtm_pkg.sv
rtl/dtm_ram_1r1w.sv
rtl/dtm_fifo.sv
rtl/dtm_rr_arb.sv
rtl/dtm_reset_sync.sv
rtl/dtm_admission.sv
rtl/dtm_admission_counters.sv
rtl/dtm_admission_decider.sv
rtl/dtm_admission_wred.sv
rtl/dtm_admission_xoff.sv
rtl/dtm_buffer.sv
rtl/dtm_buffer_bank.sv
rtl/dtm_control.sv
rtl/dtm_control_counters.sv
rtl/dtm_control_ecc_log.sv
rtl/dtm_control_group.sv
rtl/dtm_control_queue_counters.sv
rtl/dtm_control_shadow.sv
rtl/dtm_control_watermarks.sv
rtl/dtm_control_wide_counter.sv
rtl/dtm_egress_shaper.sv
rtl/dtm_desc_pool.sv
rtl/dtm_distributor.sv
rtl/dtm_distributor_bank.sv
rtl/dtm_egress.sv
rtl/dtm_egress_read.sv
rtl/dtm_egress_output.sv
rtl/dtm_egress_sched.sv
rtl/dtm_free_walker.sv
rtl/dtm_ingress_intake.sv
rtl/dtm_ingress_cells.sv
rtl/dtm_ingress.sv
rtl/dtm_link_memory.sv
rtl/dtm_mc_refcount.sv
rtl/dtm_replicator_port.sv
rtl/dtm_qm_enq_arb.sv
rtl/dtm_qm_prefetch.sv
rtl/dtm_qm_slice.sv
rtl/dtm_read_sched.sv
rtl/dtm_replicator.sv
rtl/dtm_secded_dec.sv
rtl/dtm_secded_enc.sv
rtl/dtm_top.sv
