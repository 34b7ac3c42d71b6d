# =============================================================================
# qm_slice_cut.tcl : cut the descriptor pools out of qm_slice_main
# =============================================================================

source [file join [file dirname [info script]] cut_ports.tcl]

set top   dtm_pnr_qm_slice
set lanes 8

set kept {alloc_valid alloc_idx alloc_taken desc_wr_en desc_wr_idx desc_wr_data
          link_wr_en link_wr_idx link_wr_next read_en read_idx read_desc
          read_next free_en free_idx}

# free_count is read only by the slice's assertions
set dropped {clk rst_n free_count}

# -----------------------------------------------------------------------------
# Empty the pools
# -----------------------------------------------------------------------------

blackbox dtm_desc_pool*

flatten

select -assert-count $lanes $top/c:u_qm_slice.g_lane*.u_pool

# -----------------------------------------------------------------------------
# Pool ports to partition ports
# -----------------------------------------------------------------------------

for {set lane 0} {$lane < $lanes} {incr lane} {
  cut_ports $top "u_qm_slice.g_lane\[$lane\].u_pool" $kept $dropped lane$lane
}

select -assert-none $top/x:u_qm_slice.*
select -assert-none $top/t:dtm_desc_pool*
