// ============================================================================
// cfy_jobq.sv : job queue, table prefetch and AXI4 master
// ============================================================================

`include "cfy_assert.svh"

module cfy_jobq
  import cfy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // registers
    input  ring_cfg_t                      dec_ring_i,
    input  ring_cfg_t                      enc_ring_i,
    output ring_state_t                    dec_state_o,
    output ring_state_t                    enc_state_o,
    input  job_defaults_t                  defaults_i,
    input  logic                           abort_req_valid_i,
    input  logic          [RING_IDX_W-1:0] abort_req_index_i,
    output event_t                         events_o,
    output logic                           dec_busy_o,
    output logic                           enc_busy_o,

    // AXI4 master
    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,

    // abort broadcast
    output logic             abort_valid_o,
    output logic [TAG_W-1:0] abort_tag_o,

    // candidates
    output logic        cand_valid_o,
    input  logic        cand_ready_i,
    output cand_token_t cand_o,

    // frozen-set table
    output logic                          ftab_wr_valid_o,
    output logic                          ftab_wr_half_o,
    output logic         [FTAB_ROW_W-1:0] ftab_wr_addr_o,
    output logic         [AXI_DATA_W-1:0] ftab_wr_data_o,
    output logic                          table_valid_o,
    input  logic                          table_ready_i,
    output table_token_t                  table_o,
    input  logic                          table_release_i,
    input  logic                          table_release_half_i,

    // combining buffer
    input  logic                  comb_rd_req_valid_i,
    output logic                  comb_rd_req_ready_o,
    input  logic [AXI_ADDR_W-1:0] comb_rd_req_addr_i,
    input  logic [           7:0] comb_rd_req_beats_i,
    output logic                  comb_rd_valid_o,
    input  logic                  comb_rd_ready_i,
    output logic [AXI_DATA_W-1:0] comb_rd_data_o,
    output logic                  comb_rd_last_o,
    output logic                  comb_rd_error_o,
    input  logic                  comb_wr_req_valid_i,
    output logic                  comb_wr_req_ready_o,
    input  logic [AXI_ADDR_W-1:0] comb_wr_req_addr_i,
    input  logic [           7:0] comb_wr_req_beats_i,
    input  logic                  comb_wr_valid_i,
    output logic                  comb_wr_ready_o,
    input  logic [AXI_DATA_W-1:0] comb_wr_data_i,
    input  logic                  comb_wr_last_i,
    output logic                  comb_wr_done_valid_o,
    output logic                  comb_wr_done_error_o,

    // results
    input  logic         res_valid_i,
    output logic         res_ready_o,
    input  result_beat_t res_i,

    // encoder
    output logic                       enc_ftab_wr_valid_o,
    output logic      [FTAB_ROW_W-1:0] enc_ftab_wr_addr_o,
    output logic      [AXI_DATA_W-1:0] enc_ftab_wr_data_o,
    output logic                       enc_job_valid_o,
    input  logic                       enc_job_ready_i,
    output enc_job_t                   enc_job_o,
    input  logic                       enc_done_valid_i,
    output logic                       enc_done_ready_o,
    input  enc_done_t                  enc_done_i
);

  localparam int unsigned RD_PORTS = 4;
  localparam int unsigned RD_DESC = 0;
  localparam int unsigned RD_TABLE = 1;
  localparam int unsigned RD_COMB = 2;
  localparam int unsigned RD_ENC = 3;
  localparam int unsigned WR_PORTS = 3;
  localparam int unsigned WR_COMB = 0;
  localparam int unsigned WR_RES = 1;
  localparam int unsigned WR_STAT = 2;
  localparam logic [WR_PORTS-1:0][AXI_ID_W-1:0] WR_IDS = {AXI_ID_STAT, AXI_ID_RES, AXI_ID_COMB};

  // Decode jobs fetched and not yet done with their tokens
  localparam int unsigned DEC_JOBS = 8;
  localparam int unsigned PLACE_W = $clog2(DEC_JOBS);

  `CFY_ELAB_ASSERT(
      g_rd_ids,
      AXI_ID_DESC == 4'(RD_DESC) && AXI_ID_TABLE == 4'(RD_TABLE) && AXI_ID_COMB == 4'(RD_COMB) && AXI_ID_ENC == 4'(RD_ENC),
      "cfy_jobq: read ports must match the read IDs")

  // ==========================================================================
  // AXI engines
  // ==========================================================================

  logic [RD_PORTS-1:0]                 rd_req_valid;
  logic [RD_PORTS-1:0]                 rd_req_ready;
  logic [RD_PORTS-1:0][AXI_ADDR_W-1:0] rd_req_addr;
  logic [RD_PORTS-1:0][           8:0] rd_req_beats;
  logic [RD_PORTS-1:0]                 rd_valid;
  logic [RD_PORTS-1:0]                 rd_ready;
  logic [RD_PORTS-1:0][AXI_DATA_W-1:0] rd_data;
  logic [RD_PORTS-1:0]                 rd_last;
  logic [RD_PORTS-1:0]                 rd_error;

  logic [WR_PORTS-1:0]                 wr_req_valid;
  logic [WR_PORTS-1:0]                 wr_req_ready;
  logic [WR_PORTS-1:0][AXI_ADDR_W-1:0] wr_req_addr;
  logic [WR_PORTS-1:0][           8:0] wr_req_beats;
  logic [WR_PORTS-1:0]                 wr_valid;
  logic [WR_PORTS-1:0]                 wr_ready;
  logic [WR_PORTS-1:0][AXI_DATA_W-1:0] wr_data;
  logic [WR_PORTS-1:0]                 wr_done_valid;
  logic [WR_PORTS-1:0]                 wr_done_error;

  // Buffer entries and bursts in flight per read port (descriptor, table,
  // combining buffer, encoder). The descriptor port keeps eight bursts in
  // flight and the table port sixteen, so that the reads of several jobs
  // and of five candidates overlap at the memory latency.
  cfy_axi_rd #(
      .PORTS(RD_PORTS),
      .DEPTHS('{16, 32, 32, 16}),
      .PORT_BURSTS('{8, 16, 4, 4})
  ) u_axi_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (rd_req_valid),
      .req_ready_o    (rd_req_ready),
      .req_addr_i     (rd_req_addr),
      .req_beats_i    (rd_req_beats),
      .rd_valid_o     (rd_valid),
      .rd_ready_i     (rd_ready),
      .rd_data_o      (rd_data),
      .rd_last_o      (rd_last),
      .rd_error_o     (rd_error),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

  cfy_axi_wr #(
      .PORTS  (WR_PORTS),
      .PORT_ID(WR_IDS),
      .BURSTS (16),
      .ORDER  (8)
  ) u_axi_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (wr_req_valid),
      .req_ready_o    (wr_req_ready),
      .req_addr_i     (wr_req_addr),
      .req_beats_i    (wr_req_beats),
      .wr_valid_i     (wr_valid),
      .wr_ready_o     (wr_ready),
      .wr_data_i      (wr_data),
      .done_valid_o   (wr_done_valid),
      .done_error_o   (wr_done_error),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o)
  );

  // ==========================================================================
  // Combining buffer traffic
  // ==========================================================================

  logic comb_arrive;

  assign comb_arrive = m_axi_rvalid_i && m_axi_rready_o && m_axi_rid_i == AXI_ID_W'(RD_COMB);

  cfy_jobq_comb u_comb (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .comb_rd_req_valid_i (comb_rd_req_valid_i),
      .comb_rd_req_ready_o (comb_rd_req_ready_o),
      .comb_rd_req_addr_i  (comb_rd_req_addr_i),
      .comb_rd_req_beats_i (comb_rd_req_beats_i),
      .comb_rd_valid_o     (comb_rd_valid_o),
      .comb_rd_ready_i     (comb_rd_ready_i),
      .comb_rd_data_o      (comb_rd_data_o),
      .comb_rd_last_o      (comb_rd_last_o),
      .comb_rd_error_o     (comb_rd_error_o),
      .comb_wr_req_valid_i (comb_wr_req_valid_i),
      .comb_wr_req_ready_o (comb_wr_req_ready_o),
      .comb_wr_req_addr_i  (comb_wr_req_addr_i),
      .comb_wr_req_beats_i (comb_wr_req_beats_i),
      .comb_wr_valid_i     (comb_wr_valid_i),
      .comb_wr_ready_o     (comb_wr_ready_o),
      .comb_wr_data_i      (comb_wr_data_i),
      .comb_wr_done_valid_o(comb_wr_done_valid_o),
      .comb_wr_done_error_o(comb_wr_done_error_o),
      .rd_req_valid_o      (rd_req_valid[RD_COMB]),
      .rd_req_ready_i      (rd_req_ready[RD_COMB]),
      .rd_req_addr_o       (rd_req_addr[RD_COMB]),
      .rd_req_beats_o      (rd_req_beats[RD_COMB]),
      .rd_valid_i          (rd_valid[RD_COMB]),
      .rd_ready_o          (rd_ready[RD_COMB]),
      .rd_data_i           (rd_data[RD_COMB]),
      .rd_last_i           (rd_last[RD_COMB]),
      .rd_error_i          (rd_error[RD_COMB]),
      .rd_arrive_i         (comb_arrive),
      .wr_req_valid_o      (wr_req_valid[WR_COMB]),
      .wr_req_ready_i      (wr_req_ready[WR_COMB]),
      .wr_req_addr_o       (wr_req_addr[WR_COMB]),
      .wr_req_beats_o      (wr_req_beats[WR_COMB]),
      .wr_valid_o          (wr_valid[WR_COMB]),
      .wr_ready_i          (wr_ready[WR_COMB]),
      .wr_data_o           (wr_data[WR_COMB]),
      .wr_done_valid_i     (wr_done_valid[WR_COMB]),
      .wr_done_error_i     (wr_done_error[WR_COMB])
  );

  // ==========================================================================
  // Decode descriptors and lists
  // ==========================================================================

  logic                         ent_valid;
  logic                         ent_ready;
  cand_entry_t                  ent;
  logic        [           3:0] ent_high;
  logic        [CAND_IDX_W-1:0] ent_index;
  logic                         ent_first;
  logic                         ent_last;
  logic                         ent_list_error;
  logic        [RING_IDX_W-1:0] ent_slot;
  logic        [     TAG_W-1:0] ent_tag;
  job_cfg_t                     ent_job;
  logic                         job_valid;
  logic                         job_ready;
  logic        [RING_IDX_W-1:0] job_slot;
  logic        [     TAG_W-1:0] job_tag;
  job_status_e                  job_status;
  logic        [RING_IDX_W-1:0] dec_fetch;
  logic        [     TAG_W-1:0] dec_seq;
  logic        [RING_IDX_W-1:0] dec_head;
  logic                         desc_busy;
  logic                         ent_ahead;
  logic        [   PLACE_W-1:0] ent_place;
  logic                         tok_done;
  logic        [   PLACE_W-1:0] tok_place;

  cfy_jobq_desc #(
      .JOBS(DEC_JOBS)
  ) u_desc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ring_i          (dec_ring_i),
      .defaults_i      (defaults_i),
      .fetch_o         (dec_fetch),
      .seq_o           (dec_seq),
      .busy_o          (desc_busy),
      .tok_done_i      (tok_done),
      .tok_place_i     (tok_place),
      .rd_req_valid_o  (rd_req_valid[RD_DESC]),
      .rd_req_ready_i  (rd_req_ready[RD_DESC]),
      .rd_req_addr_o   (rd_req_addr[RD_DESC]),
      .rd_req_beats_o  (rd_req_beats[RD_DESC]),
      .rd_valid_i      (rd_valid[RD_DESC]),
      .rd_ready_o      (rd_ready[RD_DESC]),
      .rd_data_i       (rd_data[RD_DESC]),
      .rd_last_i       (rd_last[RD_DESC]),
      .rd_error_i      (rd_error[RD_DESC]),
      .ent_valid_o     (ent_valid),
      .ent_ready_i     (ent_ready),
      .ent_o           (ent),
      .ent_high_o      (ent_high),
      .ent_index_o     (ent_index),
      .ent_first_o     (ent_first),
      .ent_last_o      (ent_last),
      .ent_list_error_o(ent_list_error),
      .ent_slot_o      (ent_slot),
      .ent_tag_o       (ent_tag),
      .ent_job_o       (ent_job),
      .ent_ahead_o     (ent_ahead),
      .ent_place_o     (ent_place),
      .job_valid_o     (job_valid),
      .job_ready_i     (job_ready),
      .job_slot_o      (job_slot),
      .job_tag_o       (job_tag),
      .job_status_o    (job_status)
  );

  // ==========================================================================
  // Candidate tables and tokens
  // ==========================================================================

  logic [  RING_MAX-1:0] aborted;
  logic                  res_push_valid;
  logic                  res_push_ready;
  logic [AXI_ADDR_W-1:0] res_push_addr;
  logic                  res_push_write;
  logic                  res_push_list_error;
  logic                  res_push_last;
  logic                  res_push_self;
  logic [     TAG_W-1:0] res_push_tag;
  logic [RING_IDX_W-1:0] res_push_slot;
  logic [CAND_IDX_W-1:0] res_push_index;
  logic                  tab_busy;

  cfy_jobq_tab #(
      .JOBS(DEC_JOBS)
  ) u_tab (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .ent_valid_i          (ent_valid),
      .ent_ready_o          (ent_ready),
      .ent_i                (ent),
      .ent_high_i           (ent_high),
      .ent_index_i          (ent_index),
      .ent_first_i          (ent_first),
      .ent_last_i           (ent_last),
      .ent_list_error_i     (ent_list_error),
      .ent_slot_i           (ent_slot),
      .ent_tag_i            (ent_tag),
      .ent_job_i            (ent_job),
      .ent_ahead_i          (ent_ahead),
      .ent_place_i          (ent_place),
      .aborted_i            (aborted),
      .rd_req_valid_o       (rd_req_valid[RD_TABLE]),
      .rd_req_ready_i       (rd_req_ready[RD_TABLE]),
      .rd_req_addr_o        (rd_req_addr[RD_TABLE]),
      .rd_req_beats_o       (rd_req_beats[RD_TABLE]),
      .rd_valid_i           (rd_valid[RD_TABLE]),
      .rd_ready_o           (rd_ready[RD_TABLE]),
      .rd_data_i            (rd_data[RD_TABLE]),
      .rd_last_i            (rd_last[RD_TABLE]),
      .rd_error_i           (rd_error[RD_TABLE]),
      .cand_valid_o         (cand_valid_o),
      .cand_ready_i         (cand_ready_i),
      .cand_o               (cand_o),
      .res_push_valid_o     (res_push_valid),
      .res_push_ready_i     (res_push_ready),
      .res_push_addr_o      (res_push_addr),
      .res_push_write_o     (res_push_write),
      .res_push_list_error_o(res_push_list_error),
      .res_push_last_o      (res_push_last),
      .res_push_self_o      (res_push_self),
      .res_push_tag_o       (res_push_tag),
      .res_push_slot_o      (res_push_slot),
      .res_push_index_o     (res_push_index),
      .ftab_wr_valid_o      (ftab_wr_valid_o),
      .ftab_wr_half_o       (ftab_wr_half_o),
      .ftab_wr_addr_o       (ftab_wr_addr_o),
      .ftab_wr_data_o       (ftab_wr_data_o),
      .table_valid_o        (table_valid_o),
      .table_ready_i        (table_ready_i),
      .table_o              (table_o),
      .table_release_i      (table_release_i),
      .table_release_half_i (table_release_half_i),
      .tok_done_o           (tok_done),
      .tok_place_o          (tok_place),
      .busy_o               (tab_busy)
  );

  // ==========================================================================
  // Results
  // ==========================================================================

  logic                  sum_valid;
  logic                  sum_ready;
  logic                  sum_list_error;
  logic                  sum_result_error;
  logic [CAND_IDX_W-1:0] sum_first_fail;
  logic [CAND_CNT_W-1:0] sum_completed;
  logic                  ev_crc_pass;
  logic                  ev_crc_fail;
  logic                  ev_early_term;
  logic                  ev_aborted;
  logic                  ev_cand_error;
  logic                  ev_write_error;
  logic                  res_busy;

  cfy_jobq_res u_res (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .push_valid_i      (res_push_valid),
      .push_ready_o      (res_push_ready),
      .push_addr_i       (res_push_addr),
      .push_write_i      (res_push_write),
      .push_list_error_i (res_push_list_error),
      .push_last_i       (res_push_last),
      .push_self_i       (res_push_self),
      .push_tag_i        (res_push_tag),
      .push_slot_i       (res_push_slot),
      .push_index_i      (res_push_index),
      .aborted_i         (aborted),
      .res_valid_i       (res_valid_i),
      .res_ready_o       (res_ready_o),
      .res_i             (res_i),
      .wr_req_valid_o    (wr_req_valid[WR_RES]),
      .wr_req_ready_i    (wr_req_ready[WR_RES]),
      .wr_req_addr_o     (wr_req_addr[WR_RES]),
      .wr_req_beats_o    (wr_req_beats[WR_RES]),
      .wr_valid_o        (wr_valid[WR_RES]),
      .wr_ready_i        (wr_ready[WR_RES]),
      .wr_data_o         (wr_data[WR_RES]),
      .wr_done_valid_i   (wr_done_valid[WR_RES]),
      .wr_done_error_i   (wr_done_error[WR_RES]),
      .sum_valid_o       (sum_valid),
      .sum_ready_i       (sum_ready),
      .sum_list_error_o  (sum_list_error),
      .sum_result_error_o(sum_result_error),
      .sum_first_fail_o  (sum_first_fail),
      .sum_completed_o   (sum_completed),
      .ev_crc_pass_o     (ev_crc_pass),
      .ev_crc_fail_o     (ev_crc_fail),
      .ev_early_term_o   (ev_early_term),
      .ev_aborted_o      (ev_aborted),
      .ev_error_o        (ev_cand_error),
      .ev_write_error_o  (ev_write_error),
      .busy_o            (res_busy)
  );

  // ==========================================================================
  // Encode ring
  // ==========================================================================

  logic                         enc_stat_valid;
  logic                         enc_stat_ready;
  logic        [RING_IDX_W-1:0] enc_stat_slot;
  logic        [     TAG_W-1:0] enc_stat_tag;
  job_status_e                  enc_stat_status;
  logic                         enc_stat_done;

  cfy_jobq_enc u_enc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ring_i         (enc_ring_i),
      .state_o        (enc_state_o),
      .busy_o         (enc_busy_o),
      .rd_req_valid_o (rd_req_valid[RD_ENC]),
      .rd_req_ready_i (rd_req_ready[RD_ENC]),
      .rd_req_addr_o  (rd_req_addr[RD_ENC]),
      .rd_req_beats_o (rd_req_beats[RD_ENC]),
      .rd_valid_i     (rd_valid[RD_ENC]),
      .rd_ready_o     (rd_ready[RD_ENC]),
      .rd_data_i      (rd_data[RD_ENC]),
      .rd_last_i      (rd_last[RD_ENC]),
      .rd_error_i     (rd_error[RD_ENC]),
      .ftab_wr_valid_o(enc_ftab_wr_valid_o),
      .ftab_wr_addr_o (enc_ftab_wr_addr_o),
      .ftab_wr_data_o (enc_ftab_wr_data_o),
      .job_valid_o    (enc_job_valid_o),
      .job_ready_i    (enc_job_ready_i),
      .job_o          (enc_job_o),
      .done_valid_i   (enc_done_valid_i),
      .done_ready_o   (enc_done_ready_o),
      .done_i         (enc_done_i),
      .stat_valid_o   (enc_stat_valid),
      .stat_ready_i   (enc_stat_ready),
      .stat_slot_o    (enc_stat_slot),
      .stat_tag_o     (enc_stat_tag),
      .stat_status_o  (enc_stat_status),
      .stat_done_i    (enc_stat_done)
  );

  // ==========================================================================
  // Completion and abort
  // ==========================================================================

  logic                  ev_dec_done;
  logic                  ev_enc_done;
  logic                  ev_job_error;
  logic                  ev_list_error;
  logic                  ev_status_error;
  logic                  ev_status_ring;
  logic [RING_IDX_W-1:0] ev_status_index;
  logic                  ev_abort_missed;

  cfy_jobq_done #(
      .JOBS(16)
  ) u_done (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .dec_ring_i        (dec_ring_i),
      .enc_base_i        (enc_ring_i.base),
      .dec_fetch_i       (dec_fetch),
      .dec_seq_i         (dec_seq),
      .dec_head_o        (dec_head),
      .job_valid_i       (job_valid),
      .job_ready_o       (job_ready),
      .job_slot_i        (job_slot),
      .job_tag_i         (job_tag),
      .job_status_i      (job_status),
      .sum_valid_i       (sum_valid),
      .sum_ready_o       (sum_ready),
      .sum_list_error_i  (sum_list_error),
      .sum_result_error_i(sum_result_error),
      .sum_first_fail_i  (sum_first_fail),
      .sum_completed_i   (sum_completed),
      .enc_valid_i       (enc_stat_valid),
      .enc_ready_o       (enc_stat_ready),
      .enc_slot_i        (enc_stat_slot),
      .enc_tag_i         (enc_stat_tag),
      .enc_status_i      (enc_stat_status),
      .enc_done_o        (enc_stat_done),
      .abort_req_valid_i (abort_req_valid_i),
      .abort_req_index_i (abort_req_index_i),
      .aborted_o         (aborted),
      .abort_valid_o     (abort_valid_o),
      .abort_tag_o       (abort_tag_o),
      .wr_req_valid_o    (wr_req_valid[WR_STAT]),
      .wr_req_ready_i    (wr_req_ready[WR_STAT]),
      .wr_req_addr_o     (wr_req_addr[WR_STAT]),
      .wr_req_beats_o    (wr_req_beats[WR_STAT]),
      .wr_valid_o        (wr_valid[WR_STAT]),
      .wr_ready_i        (wr_ready[WR_STAT]),
      .wr_data_o         (wr_data[WR_STAT]),
      .wr_done_valid_i   (wr_done_valid[WR_STAT]),
      .wr_done_error_i   (wr_done_error[WR_STAT]),
      .ev_dec_done_o     (ev_dec_done),
      .ev_enc_done_o     (ev_enc_done),
      .ev_job_error_o    (ev_job_error),
      .ev_list_error_o   (ev_list_error),
      .ev_status_error_o (ev_status_error),
      .ev_status_ring_o  (ev_status_ring),
      .ev_status_index_o (ev_status_index),
      .ev_abort_missed_o (ev_abort_missed)
  );

  // ==========================================================================
  // Events and state
  // ==========================================================================

  // Candidate and job errors share one counter event. A collision is held
  // for a later cycle so that no error goes uncounted.
  logic [1:0] error_owed_q;
  logic       error_event;

  assign error_event = ev_cand_error || ev_list_error || error_owed_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_owed_q <= '0;
    end else begin
      error_owed_q <= error_owed_q + 2'(ev_cand_error) + 2'(ev_list_error) - 2'(error_event);
    end
  end

  always_comb begin
    events_o                    = '0;
    events_o.dec_job_done       = ev_dec_done;
    events_o.enc_job_done       = ev_enc_done;
    events_o.job_error          = ev_job_error;
    events_o.result_write_error = ev_write_error;
    events_o.status_write_error = ev_status_error;
    events_o.status_error_ring  = ev_status_ring;
    events_o.status_error_index = ev_status_index;
    events_o.abort_missed       = ev_abort_missed;
    events_o.cand_crc_pass      = ev_crc_pass;
    events_o.cand_crc_fail      = ev_crc_fail;
    events_o.cand_early_term    = ev_early_term;
    events_o.cand_aborted       = ev_aborted;
    events_o.cand_error         = error_event;
  end

  assign dec_state_o.head  = dec_head;
  assign dec_state_o.fetch = dec_fetch;
  assign dec_state_o.seq   = dec_seq;
  assign dec_busy_o        = desc_busy || tab_busy || res_busy || dec_head != dec_fetch;

  // ==========================================================================
  // Checks
  // ==========================================================================

  // Write-back bursts are sized from the request beats, so the last flag is
  // not used.
  logic comb_last_unused;
  assign comb_last_unused = comb_wr_last_i;

  `CFY_ASSERT_STABLE_HS(a_enc_done_hs, enc_done_valid_i, enc_done_ready_o, enc_done_i)
  `CFY_ASSERT_NEVER(a_error_owed, error_owed_q == 2'd3)
  `CFY_ASSERT_NEVER(a_abort_no_job, abort_valid_o && dec_head == dec_fetch && !desc_busy)
  `CFY_ASSERT_KNOWN(a_ctrl_known, {cand_valid_o, table_valid_o, ftab_wr_valid_o, res_ready_o,
                                   enc_job_valid_o, abort_valid_o, events_o})

  // The combining port's own count of its beats against the read engine
`ifdef CFY_ASSERT_ON
`ifndef SYNTHESIS
  `CFY_ASSERT(
      a_comb_drained,
      u_comb.drained |-> u_axi_rd.g_port[RD_COMB].stored_q == '0 && !u_axi_rd.rd_pend_q[RD_COMB] && u_axi_rd.g_port[RD_COMB].out_count <= 2'd1)
  // Every combining request, the next buffer after a body dropped by an
  // abort included, starts with the port's region of the read buffer empty.
  `CFY_ASSERT(
      a_comb_start_empty,
      u_comb.piece_issue && u_comb.first_piece_q |-> u_axi_rd.g_port[RD_COMB].stored_q == '0)
`endif
`endif

endmodule
