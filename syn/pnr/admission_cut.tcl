# =============================================================================
# admission_cut.tcl : cut the counters out of admission_main
# =============================================================================

source [file join [file dirname [info script]] cut_ports.tcl]

set top dtm_pnr_admission

set kept {admit shared_size pg_dt_shift queue_dt_shift slice_desc_limit port_desc_limit
          desc_reserve min_used shared_used headroom_used queue_cells slice_open port_open
          desc_low shared_total pg_limit class_limit}

# The descriptor counts feed only the unit's assertions
set dropped {clk rst_n release_cell rel_free_valid rel_free wk_free_valid wk_free charge_ret deq_valid
             slice_descs port_descs}

# Releases, returns, dequeues and walker frees reach only the counters, and
# the queue counts leave the unit from there
set unit_ports {release_cell rel_free_valid rel_free wk_free_valid wk_free charge_ret deq_valid
                queue_cells}

# -----------------------------------------------------------------------------
# Empty the counters
# -----------------------------------------------------------------------------

blackbox dtm_admission_counters*

flatten

# -----------------------------------------------------------------------------
# Submodule ports to partition ports
# -----------------------------------------------------------------------------

cut_ports $top u_admission.u_counters $kept $dropped counters

# -----------------------------------------------------------------------------
# Unit ports of the counters partition
# -----------------------------------------------------------------------------
# The whole-unit block carries these ports for the gate flow. The inputs load
# nothing here once the counters are cut, and the queue counts are read from
# the counters partition.

foreach port $unit_ports {
  select -assert-count 1 $top/x:$port
  delete -port $top/x:$port
}

select -assert-none $top/x:u_admission.*
select -assert-none $top/t:dtm_admission_counters*
