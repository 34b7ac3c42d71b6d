# =============================================================================
# control_cut.tcl : cut the other control partitions out of control_main
# =============================================================================

source [file join [file dirname [info script]] cut_ports.tcl]

set top dtm_pnr_control

# Instance, ports kept at the cut, ports dropped
set cuts {
  u_shadow {wr_valid wr_addr wr_data wr_strobe commit rd_addr rd_word}
           {clk rst_n cfg cfg_commit}
  u_queue_counters {rd_start rd_ready rd_queue rd_counter rd_value}
                   {clk rst_n stream_valid stream_head stream_ack deq_desc_valid
                    deq_desc adm_event}
}

# Unit ports that reach only the cut submodules
set unit_ports {cfg cfg_commit stream_valid stream_head stream_ack deq_desc_valid deq_desc}

# -----------------------------------------------------------------------------
# Empty the cut submodules
# -----------------------------------------------------------------------------

foreach {instance kept dropped} $cuts {
  set module [string range $instance 2 end]
  blackbox dtm_control_$module*
}

flatten

# -----------------------------------------------------------------------------
# Submodule ports to partition ports
# -----------------------------------------------------------------------------

foreach {instance kept dropped} $cuts {
  cut_ports $top u_control.$instance $kept $dropped [string range $instance 2 end]
}

# -----------------------------------------------------------------------------
# Unit ports of the other partitions
# -----------------------------------------------------------------------------
# The whole-unit block carries these ports for the gate flow. Once the cut
# ports above are dropped, they connect to nothing in this partition.

foreach port $unit_ports {
  select -assert-count 1 $top/x:$port
  delete -port $top/x:$port
}

select -assert-none $top/x:u_control.*
select -assert-none $top/t:dtm_control_*
