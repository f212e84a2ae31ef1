// ============================================================================
// core_int_acct.vlt : scheduler nets read by the cycle account
// ============================================================================

`verilator_config

public_flat_rd -module "core_int_top" -var "op_valid"
public_flat_rd -module "core_int_top" -var "op_pre"
public_flat_rd -module "core_int_top" -var "ahead_valid"
public_flat_rd -module "cfy_seq_sched" -var "sym_q"
public_flat_rd -module "cfy_seq_sched" -var "issue_slot"
public_flat_rd -module "cfy_seq_sched" -var "issue_hold"
public_flat_rd -module "cfy_seq_sched" -var "is_leaf"
public_flat_rd -module "cfy_seq_sched" -var "zero_here"
public_flat_rd -module "cfy_seq_sched" -var "zero_hold_q"
public_flat_rd -module "cfy_seq_sched" -var "long_drain_q"
public_flat_rd -module "cfy_seq_sched" -var "psum_wait_q"
public_flat_rd -module "cfy_seq_sched" -var "node_busy_i"
public_flat_rd -module "cfy_seq_sched" -var "node_done_i"
public_flat_rd -module "cfy_seq_sched" -var "surv_valid_i"
public_flat_rd -module "cfy_seq_sched" -var "surv_symbol_i"
public_flat_rd -module "cfy_node" -var "phase_q"
public_flat_rd -module "cfy_node" -var "more_steps"
public_flat_rd -module "cfy_node" -var "next_ready"
public_flat_rd -module "cfy_node" -var "dec_flight_q"
public_flat_rd -module "cfy_node" -var "stage_valid"
