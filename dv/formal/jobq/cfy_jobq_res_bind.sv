// ============================================================================
// cfy_jobq_res_bind.sv : write-back order checker bound into cfy_jobq_res
// ============================================================================

bind cfy_jobq_res cfy_jobq_res_chk #(
    .BEATS(BEATS)
) u_res_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .push_valid_i      (push_valid_i),
    .push_ready_o      (push_ready_o),
    .push_addr_i       (push_addr_i),
    .push_write_i      (push_write_i),
    .push_list_error_i (push_list_error_i),
    .push_last_i       (push_last_i),
    .push_index_i      (push_index_i),
    .wr_req_valid_o    (wr_req_valid_o),
    .wr_req_ready_i    (wr_req_ready_i),
    .wr_req_addr_o     (wr_req_addr_o),
    .wr_req_beats_o    (wr_req_beats_o),
    .wr_valid_o        (wr_valid_o),
    .wr_ready_i        (wr_ready_i),
    .wr_data_o         (wr_data_o),
    .wr_done_valid_i   (wr_done_valid_i),
    .wr_done_error_i   (wr_done_error_i),
    .sum_valid_o       (sum_valid_o),
    .sum_ready_i       (sum_ready_i),
    .sum_list_error_o  (sum_list_error_o),
    .sum_result_error_o(sum_result_error_o),
    .sum_first_fail_o  (sum_first_fail_o),
    .sum_completed_o   (sum_completed_o)
);
