// ============================================================================
// cfy_jobq_done_bind.sv : status word order checker bound into cfy_jobq_done
// ============================================================================

bind cfy_jobq_done cfy_jobq_done_chk u_done_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .dec_base_i     (dec_ring_i.base),
    .dec_size_log2_i(dec_ring_i.size_log2),
    .enc_base_i     (enc_base_i),
    .dec_head_o     (dec_head_o),
    .job_valid_i    (job_valid_i),
    .job_ready_o    (job_ready_o),
    .job_slot_i     (job_slot_i),
    .job_tag_i      (job_tag_i),
    .job_status_i   (job_status_i),
    .sum_valid_i    (sum_valid_i),
    .sum_ready_o    (sum_ready_o),
    .enc_valid_i    (enc_valid_i),
    .enc_ready_o    (enc_ready_o),
    .enc_slot_i     (enc_slot_i),
    .enc_tag_i      (enc_tag_i),
    .enc_status_i   (enc_status_i),
    .enc_done_o     (enc_done_o),
    .wr_req_valid_o (wr_req_valid_o),
    .wr_req_ready_i (wr_req_ready_i),
    .wr_req_addr_o  (wr_req_addr_o),
    .wr_req_beats_o (wr_req_beats_o),
    .wr_valid_o     (wr_valid_o),
    .wr_ready_i     (wr_ready_i),
    .wr_data_o      (wr_data_o),
    .wr_done_valid_i(wr_done_valid_i)
);
