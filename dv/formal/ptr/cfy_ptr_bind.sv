// ============================================================================
// cfy_ptr_bind.sv : path ownership checker bound into cfy_ptr
// ============================================================================

bind cfy_ptr cfy_ptr_chk_all #(
    .SLOTS      (SLOTS),
    .LEVEL_COUNT(LEVEL_COUNT)
) u_ptr_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .cand_start_i         (cand_start_i),
    .surv_valid_i         (surv_valid_i),
    .surv_i               (surv_i),
    .surv_all_frozen_i    (surv_all_frozen_i),
    .level_written_i      (level_written_i),
    .level_written_level_i(level_written_level_i),
    .slot_of_pos_o        (slot_of_pos_o),
    .rd_ptr_o             (rd_ptr_o)
);
