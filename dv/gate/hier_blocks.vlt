// =============================================================================
// hier_blocks.vlt : units of the netlist compiled on their own
// =============================================================================

`verilator_config

// One Verilator run over the whole netlist needs more memory than a shared
// machine has, so each large unit is compiled as its own block.
hier_block -module "dtm_admission$*"
hier_block -module "dtm_buffer_bank$*"
hier_block -module "dtm_control$*"
hier_block -module "dtm_distributor$*"
hier_block -module "dtm_ingress$*"
hier_block -module "dtm_link_memory$*"
hier_block -module "dtm_mc_refcount$*"
hier_block -module "dtm_qm_slice$*"
hier_block -module "dtm_replicator$*"
