// ============================================================================
// cfy_lpn_bind.sv : pruning rule checker bound into cfy_lpn
// ============================================================================

bind cfy_lpn cfy_lpn_chk u_lpn_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cand_start_i     (cand_start_i),
    .l_log2_i         (cfg_i.l_log2),
    .m_log2_i         (cfg_i.m_log2),
    .q_i              (cfg_i.q),
    .scr_valid_i      (scr_valid_i),
    .scr_cost_i       (scr_cost_i),
    .scr_hyp_valid_i  (scr_hyp_valid_i),
    .scr_all_frozen_i (scr_info_i.all_frozen),
    .node_valid_i     (node_valid_i),
    .node_all_frozen_i(node_info_i.all_frozen),
    .node_cost_i      (node_cost_i),
    .node_upd_cost_i  (node_upd_cost_i),
    .pos_active_o     (pos_active_o),
    .surv_valid_o     (surv_valid_o),
    .surv_o           (surv_o),
    .pm_o             (pm_o),
    .offset_o         (offset_o)
);
