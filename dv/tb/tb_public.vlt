`verilator_config
// ============================================================================
// tb_public.vlt : package sizes and fast-node probes read by the testbench
// ============================================================================

public -module "cfy_pkg" -var "NMAX"
public -module "cfy_pkg" -var "LMAX"

// Node phases of the bound cfy_fast_cover, read each cycle
public_flat_rd -module "cfy_fast_cover" -var "cand_start_i"
public_flat_rd -module "cfy_fast_cover" -var "node_start_i"
public_flat_rd -module "cfy_fast_cover" -var "node_kind_i"
public_flat_rd -module "cfy_fast_cover" -var "node_last_i"
public_flat_rd -module "cfy_fast_cover" -var "several_chunks"
public_flat_rd -module "cfy_fast_cover" -var "step_valid_i"
public_flat_rd -module "cfy_fast_cover" -var "split_step"
public_flat_rd -module "cfy_fast_cover" -var "split_end"
public_flat_rd -module "cfy_fast_cover" -var "splits_open_q"
public_flat_rd -module "cfy_fast_cover" -var "node_end"
public_flat_rd -module "cfy_fast_cover" -var "abort_seen"
