// ============================================================================
// tb_llrin_top.sv : front end and pre-computation under one bench top
// ============================================================================

module tb_llrin_top
  import cfy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [LLR_TDATA_W-1:0] s_llr_tdata_i,
    input  logic                   s_llr_tlast_i,
    input  logic [LLR_TUSER_W-1:0] s_llr_tuser_i,
    input  logic                   s_llr_tvalid_i,
    output logic                   s_llr_tready_o,

    // Candidate token fields
    input  logic                           cand_valid_i,
    output logic                           cand_ready_o,
    input  logic          [     TAG_W-1:0] cand_tag_i,
    input  logic          [CAND_IDX_W-1:0] cand_index_i,
    input  logic                           cand_first_i,
    input  logic                           cand_last_i,
    input  logic          [           3:0] cand_status_i,
    input  logic          [  N_LOG2_W-1:0] cand_n_log2_i,
    input  logic          [       E_W-1:0] cand_e_i,
    input  logic          [           1:0] cand_mode_i,
    input  logic          [   SHIFT_W-1:0] cand_shift_i,
    input  logic                           cand_comb_read_i,
    input  logic                           cand_comb_write_i,
    input  logic          [AXI_ADDR_W-1:0] cand_comb_addr_i,
    input  subblock_map_t                  cand_map_i,

    input logic             abort_valid_i,
    input logic [TAG_W-1:0] abort_tag_i,

    output logic                  comb_rd_req_valid_o,
    input  logic                  comb_rd_req_ready_i,
    output logic [AXI_ADDR_W-1:0] comb_rd_req_addr_o,
    output logic [           7:0] comb_rd_req_beats_o,
    input  logic                  comb_rd_valid_i,
    output logic                  comb_rd_ready_o,
    input  logic [AXI_DATA_W-1:0] comb_rd_data_i,
    input  logic                  comb_rd_last_i,
    input  logic                  comb_rd_error_i,
    output logic                  comb_wr_req_valid_o,
    input  logic                  comb_wr_req_ready_i,
    output logic [AXI_ADDR_W-1:0] comb_wr_req_addr_o,
    output logic [           7:0] comb_wr_req_beats_o,
    output logic                  comb_wr_valid_o,
    input  logic                  comb_wr_ready_i,
    output logic [AXI_DATA_W-1:0] comb_wr_data_o,
    output logic                  comb_wr_last_o,
    input  logic                  comb_wr_done_valid_i,
    input  logic                  comb_wr_done_error_i,

    // Bank token fields
    output logic                  bank_valid_o,
    input  logic                  bank_ready_i,
    output logic [     TAG_W-1:0] bank_tag_o,
    output logic [CAND_IDX_W-1:0] bank_index_o,
    output logic [           3:0] bank_status_o,
    output logic                  bank_id_o,
    output logic                  bank_comb_updated_o,

    input  logic                     pcms_start_i,
    input  logic                     pcms_start_bank_i,
    input  logic      [N_LOG2_W-1:0] pcms_start_n_log2_i,
    output logic                     pcms_done_o,
    output logic                     l1_wr_valid_o,
    output l1_write_t                l1_wr_o,

    // A bank held by no candidate and not taken in this cycle, for the rate
    // measurement
    output logic bank_free_o
);

  cand_token_t                             cand;
  bank_token_t                             bank;
  logic                                    bank_rd_valid;
  logic                                    bank_rd_bank;
  logic        [     POS_W-5:0]            bank_rd_lo_row;
  logic        [     POS_W-5:0]            bank_rd_hi_row;
  logic        [PCMS_PAIRS-1:0][LLR_W-1:0] bank_rd_lo;
  logic        [PCMS_PAIRS-1:0][LLR_W-1:0] bank_rd_hi;
  logic                                    bank_release;
  logic                                    bank_release_id;

  always_comb begin
    cand            = '0;
    cand.tag        = cand_tag_i;
    cand.index      = cand_index_i;
    cand.first      = cand_first_i;
    cand.last       = cand_last_i;
    cand.status     = cand_status_e'(cand_status_i);
    cand.n_log2     = cand_n_log2_i;
    cand.k          = K_W'(1);
    cand.e          = cand_e_i;
    cand.mode       = rr_mode_e'(cand_mode_i);
    cand.llr_shift  = cand_shift_i;
    cand.comb_read  = cand_comb_read_i;
    cand.comb_write = cand_comb_write_i;
    cand.comb_addr  = cand_comb_addr_i;
    cand.map        = cand_map_i;
  end

  assign bank_tag_o          = bank.cand.tag;
  assign bank_index_o        = bank.cand.index;
  assign bank_status_o       = bank.cand.status;
  assign bank_id_o           = bank.bank;
  assign bank_comb_updated_o = bank.comb_updated;
  assign bank_free_o         = !(&(u_llrin.u_frame.bank_busy_q | u_llrin.u_frame.bank_clear_o));

  cfy_llrin u_llrin (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .s_llr_tdata_i       (s_llr_tdata_i),
      .s_llr_tlast_i       (s_llr_tlast_i),
      .s_llr_tuser_i       (s_llr_tuser_i),
      .s_llr_tvalid_i      (s_llr_tvalid_i),
      .s_llr_tready_o      (s_llr_tready_o),
      .cand_valid_i        (cand_valid_i),
      .cand_ready_o        (cand_ready_o),
      .cand_i              (cand),
      .abort_valid_i       (abort_valid_i),
      .abort_tag_i         (abort_tag_i),
      .comb_rd_req_valid_o (comb_rd_req_valid_o),
      .comb_rd_req_ready_i (comb_rd_req_ready_i),
      .comb_rd_req_addr_o  (comb_rd_req_addr_o),
      .comb_rd_req_beats_o (comb_rd_req_beats_o),
      .comb_rd_valid_i     (comb_rd_valid_i),
      .comb_rd_ready_o     (comb_rd_ready_o),
      .comb_rd_data_i      (comb_rd_data_i),
      .comb_rd_last_i      (comb_rd_last_i),
      .comb_rd_error_i     (comb_rd_error_i),
      .comb_wr_req_valid_o (comb_wr_req_valid_o),
      .comb_wr_req_ready_i (comb_wr_req_ready_i),
      .comb_wr_req_addr_o  (comb_wr_req_addr_o),
      .comb_wr_req_beats_o (comb_wr_req_beats_o),
      .comb_wr_valid_o     (comb_wr_valid_o),
      .comb_wr_ready_i     (comb_wr_ready_i),
      .comb_wr_data_o      (comb_wr_data_o),
      .comb_wr_last_o      (comb_wr_last_o),
      .comb_wr_done_valid_i(comb_wr_done_valid_i),
      .comb_wr_done_error_i(comb_wr_done_error_i),
      .bank_valid_o        (bank_valid_o),
      .bank_ready_i        (bank_ready_i),
      .bank_o              (bank),
      .bank_rd_valid_i     (bank_rd_valid),
      .bank_rd_bank_i      (bank_rd_bank),
      .bank_rd_lo_row_i    (bank_rd_lo_row),
      .bank_rd_hi_row_i    (bank_rd_hi_row),
      .bank_rd_lo_o        (bank_rd_lo),
      .bank_rd_hi_o        (bank_rd_hi),
      .bank_release_i      (bank_release),
      .bank_release_id_i   (bank_release_id)
  );

  cfy_pcms u_pcms (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (pcms_start_i),
      .start_bank_i     (pcms_start_bank_i),
      .start_n_log2_i   (pcms_start_n_log2_i),
      .done_o           (pcms_done_o),
      .bank_rd_valid_o  (bank_rd_valid),
      .bank_rd_bank_o   (bank_rd_bank),
      .bank_rd_lo_row_o (bank_rd_lo_row),
      .bank_rd_hi_row_o (bank_rd_hi_row),
      .bank_rd_lo_i     (bank_rd_lo),
      .bank_rd_hi_i     (bank_rd_hi),
      .bank_release_o   (bank_release),
      .bank_release_id_o(bank_release_id),
      .l1_wr_valid_o    (l1_wr_valid_o),
      .l1_wr_o          (l1_wr_o)
  );

endmodule
