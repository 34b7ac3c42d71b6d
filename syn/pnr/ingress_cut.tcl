# =============================================================================
# ingress_cut.tcl : cut one ingress partition out of the other
# =============================================================================

source [file join [file dirname [info script]] cut_ports.tcl]

set top dtm_pnr_ingress

# Ports between intake and cell assembly, the same on both sides of the cut
set cut {stage_pops info_pop decision_pop have_one have_two head0 head1 info_head info_empty
         decision_head decision_empty}

# Unit ports of each side
set intake_ports {ready_rst_n s_axis_tvalid s_axis_tready s_axis_tdata s_axis_tkeep s_axis_tlast
                  s_axis_tuser hdr_valid hdr adm_rsp_valid adm_rsp}
set cells_ports {wr_req_valid wr_req cell_data wr_gnt_valid wr_gnt_cell progress enq_valid
                 single_valid single_job
                 enq_req enq_ready walk_valid walk_job walk_ready charge_ret rx_event}

# ingress_main keeps the cell assembly and cuts the intake out, and
# ingress_intake keeps the intake and cuts the cell assembly out
if {$::env(DESIGN_NICKNAME) eq "dtm_ingress_main"} {
  set cut_module intake
  set cut_ports  $intake_ports
} else {
  set cut_module cells
  set cut_ports  $cells_ports
}

# -----------------------------------------------------------------------------
# Empty the cut submodule
# -----------------------------------------------------------------------------

blackbox dtm_ingress_$cut_module*

flatten

# -----------------------------------------------------------------------------
# Submodule ports to partition ports
# -----------------------------------------------------------------------------

cut_ports $top u_ingress.u_$cut_module $cut [concat clk rst_n $cut_ports] $cut_module

# -----------------------------------------------------------------------------
# Unit ports of the other partition
# -----------------------------------------------------------------------------
# The run-time configuration reaches no logic of the ingress, so neither
# partition carries its 4,563 pins.

foreach port [concat $cut_ports cfg] {
  select -assert-count 1 $top/x:$port
  delete -port $top/x:$port
}

select -assert-none $top/x:u_ingress.*
select -assert-none $top/t:dtm_ingress_$cut_module*
