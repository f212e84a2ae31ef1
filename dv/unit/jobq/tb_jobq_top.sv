// ============================================================================
// tb_jobq_top.sv : cfy_jobq with its structures flattened for the testbench
// ============================================================================

module tb_jobq_top
  import cfy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // rings and defaults
    input  logic                  dec_enable_i,
    input  logic [AXI_ADDR_W-1:0] dec_base_i,
    input  logic [           2:0] dec_size_i,
    input  logic [           5:0] dec_tail_i,
    input  logic                  enc_enable_i,
    input  logic [AXI_ADDR_W-1:0] enc_base_i,
    input  logic [           2:0] enc_size_i,
    input  logic [           5:0] enc_tail_i,
    output logic [           5:0] dec_head_o,
    output logic [           5:0] dec_fetch_o,
    output logic [           7:0] dec_seq_o,
    output logic [           5:0] enc_head_o,
    output logic [           5:0] enc_fetch_o,
    output logic [           7:0] enc_seq_o,
    input  logic [           1:0] def_l_log2_i,
    input  logic [           1:0] def_m_log2_i,
    input  logic [           4:0] def_q_i,
    input  logic [           5:0] def_crc_len_i,
    input  logic [          31:0] def_crc_poly_i,
    input  logic [          31:0] def_crc_init_i,
    input  logic [          19:0] def_et_i,
    input  logic [           3:0] def_fast_i,
    input  logic                  abort_req_valid_i,
    input  logic [           5:0] abort_req_index_i,
    output logic [          17:0] events_o,
    output logic                  dec_busy_o,
    output logic                  enc_busy_o,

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

    output logic             abort_valid_o,
    output logic [TAG_W-1:0] abort_tag_o,

    // candidate token fields
    output logic         cand_valid_o,
    input  logic         cand_ready_i,
    output logic [  7:0] cand_tag_o,
    output logic [  5:0] cand_index_o,
    output logic         cand_first_o,
    output logic         cand_last_o,
    output logic [  3:0] cand_status_o,
    output logic [  1:0] cand_l_log2_o,
    output logic [  1:0] cand_m_log2_o,
    output logic [  4:0] cand_q_o,
    output logic [  5:0] cand_crc_len_o,
    output logic [ 31:0] cand_crc_poly_o,
    output logic [ 31:0] cand_crc_init_o,
    output logic [ 19:0] cand_et_o,
    output logic [  3:0] cand_fast_o,
    output logic [  3:0] cand_n_log2_o,
    output logic [ 10:0] cand_k_o,
    output logic [ 13:0] cand_e_o,
    output logic [  1:0] cand_mode_o,
    output logic [  1:0] cand_shift_o,
    output logic         cand_comb_read_o,
    output logic         cand_comb_write_o,
    output logic [ 39:0] cand_comb_addr_o,
    output logic [ 15:0] cand_id_o,
    output logic [159:0] cand_map_o,

    output logic                  ftab_wr_valid_o,
    output logic                  ftab_wr_half_o,
    output logic [           2:0] ftab_wr_addr_o,
    output logic [AXI_DATA_W-1:0] ftab_wr_data_o,
    output logic                  table_valid_o,
    input  logic                  table_ready_i,
    output logic                  table_half_o,
    output logic                  table_loaded_o,
    output logic [           3:0] table_status_o,
    input  logic                  table_release_i,
    input  logic                  table_release_half_i,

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

    // result beat fields
    input  logic                  res_valid_i,
    output logic                  res_ready_o,
    input  logic [AXI_DATA_W-1:0] res_data_i,
    input  logic                  res_record_i,
    input  logic                  res_last_i,

    output logic                  enc_ftab_wr_valid_o,
    output logic [           2:0] enc_ftab_wr_addr_o,
    output logic [AXI_DATA_W-1:0] enc_ftab_wr_data_o,
    output logic                  enc_job_valid_o,
    input  logic                  enc_job_ready_i,
    output logic [           7:0] enc_job_tag_o,
    output logic                  enc_job_ok_o,
    output logic [           3:0] enc_job_n_log2_o,
    output logic [          10:0] enc_job_k_o,
    output logic [          13:0] enc_job_e_o,
    output logic [         159:0] enc_job_map_o,
    input  logic                  enc_done_valid_i,
    output logic                  enc_done_ready_o,
    input  logic [           7:0] enc_done_tag_i,
    input  logic [           3:0] enc_done_status_i
);

  ring_cfg_t     dec_ring;
  ring_cfg_t     enc_ring;
  ring_state_t   dec_state;
  ring_state_t   enc_state;
  job_defaults_t defaults;
  event_t        events;
  cand_token_t   cand;
  table_token_t  table_token;
  result_beat_t  res_beat;
  enc_job_t      enc_job;
  enc_done_t     enc_done;

  assign dec_ring = '{
          enable: dec_enable_i,
          base: dec_base_i,
          size_log2: dec_size_i,
          tail: dec_tail_i
      };
  assign enc_ring = '{
          enable: enc_enable_i,
          base: enc_base_i,
          size_log2: enc_size_i,
          tail: enc_tail_i
      };
  assign defaults = '{
          fast: fast_kinds_t'(def_fast_i),
          l_log2: def_l_log2_i,
          m_log2: def_m_log2_i,
          q: def_q_i,
          crc_len: def_crc_len_i,
          crc_poly: def_crc_poly_i,
          crc_init: def_crc_init_i,
          et_threshold: def_et_i
      };
  assign res_beat = '{data: res_data_i, record: res_record_i, last: res_last_i};
  assign enc_done = '{tag: enc_done_tag_i, status: job_status_e'(enc_done_status_i)};

  assign dec_head_o = dec_state.head;
  assign dec_fetch_o = dec_state.fetch;
  assign dec_seq_o = dec_state.seq;
  assign enc_head_o = enc_state.head;
  assign enc_fetch_o = enc_state.fetch;
  assign enc_seq_o = enc_state.seq;
  assign events_o = {
    events.dec_job_done,
    events.enc_job_done,
    events.job_error,
    events.result_write_error,
    events.status_write_error,
    events.status_error_ring,
    events.status_error_index,
    events.abort_missed,
    events.cand_crc_pass,
    events.cand_crc_fail,
    events.cand_early_term,
    events.cand_aborted,
    events.cand_error
  };

  assign cand_tag_o = cand.tag;
  assign cand_index_o = cand.index;
  assign cand_first_o = cand.first;
  assign cand_last_o = cand.last;
  assign cand_status_o = cand.status;
  assign cand_l_log2_o = cand.job.l_log2;
  assign cand_m_log2_o = cand.job.m_log2;
  assign cand_q_o = cand.job.q;
  assign cand_crc_len_o = cand.job.crc_len;
  assign cand_crc_poly_o = cand.job.crc_poly;
  assign cand_crc_init_o = cand.job.crc_init;
  assign cand_et_o = cand.job.et_threshold;
  assign cand_fast_o = cand.job.fast;
  assign cand_n_log2_o = cand.n_log2;
  assign cand_k_o = cand.k;
  assign cand_e_o = cand.e;
  assign cand_mode_o = cand.mode;
  assign cand_shift_o = cand.llr_shift;
  assign cand_comb_read_o = cand.comb_read;
  assign cand_comb_write_o = cand.comb_write;
  assign cand_comb_addr_o = cand.comb_addr;
  assign cand_id_o = cand.id;
  assign cand_map_o = cand.map;

  assign table_half_o = table_token.half;
  assign table_loaded_o = table_token.loaded;
  assign table_status_o = table_token.status;

  assign enc_job_tag_o = enc_job.tag;
  assign enc_job_ok_o = enc_job.valid_job;
  assign enc_job_n_log2_o = enc_job.n_log2;
  assign enc_job_k_o = enc_job.k;
  assign enc_job_e_o = enc_job.e;
  assign enc_job_map_o = enc_job.map;

  logic enc_job_unused;
  assign enc_job_unused = ^{enc_job.mode, enc_job.crc_len, enc_job.crc_poly, enc_job.crc_init,
                            enc_job.id};

  cfy_jobq u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .dec_ring_i          (dec_ring),
      .enc_ring_i          (enc_ring),
      .dec_state_o         (dec_state),
      .enc_state_o         (enc_state),
      .defaults_i          (defaults),
      .abort_req_valid_i   (abort_req_valid_i),
      .abort_req_index_i   (abort_req_index_i),
      .events_o            (events),
      .dec_busy_o          (dec_busy_o),
      .enc_busy_o          (enc_busy_o),
      .m_axi_awid_o        (m_axi_awid_o),
      .m_axi_awaddr_o      (m_axi_awaddr_o),
      .m_axi_awlen_o       (m_axi_awlen_o),
      .m_axi_awsize_o      (m_axi_awsize_o),
      .m_axi_awburst_o     (m_axi_awburst_o),
      .m_axi_awvalid_o     (m_axi_awvalid_o),
      .m_axi_awready_i     (m_axi_awready_i),
      .m_axi_wdata_o       (m_axi_wdata_o),
      .m_axi_wstrb_o       (m_axi_wstrb_o),
      .m_axi_wlast_o       (m_axi_wlast_o),
      .m_axi_wvalid_o      (m_axi_wvalid_o),
      .m_axi_wready_i      (m_axi_wready_i),
      .m_axi_bid_i         (m_axi_bid_i),
      .m_axi_bresp_i       (m_axi_bresp_i),
      .m_axi_bvalid_i      (m_axi_bvalid_i),
      .m_axi_bready_o      (m_axi_bready_o),
      .m_axi_arid_o        (m_axi_arid_o),
      .m_axi_araddr_o      (m_axi_araddr_o),
      .m_axi_arlen_o       (m_axi_arlen_o),
      .m_axi_arsize_o      (m_axi_arsize_o),
      .m_axi_arburst_o     (m_axi_arburst_o),
      .m_axi_arvalid_o     (m_axi_arvalid_o),
      .m_axi_arready_i     (m_axi_arready_i),
      .m_axi_rid_i         (m_axi_rid_i),
      .m_axi_rdata_i       (m_axi_rdata_i),
      .m_axi_rresp_i       (m_axi_rresp_i),
      .m_axi_rlast_i       (m_axi_rlast_i),
      .m_axi_rvalid_i      (m_axi_rvalid_i),
      .m_axi_rready_o      (m_axi_rready_o),
      .abort_valid_o       (abort_valid_o),
      .abort_tag_o         (abort_tag_o),
      .cand_valid_o        (cand_valid_o),
      .cand_ready_i        (cand_ready_i),
      .cand_o              (cand),
      .ftab_wr_valid_o     (ftab_wr_valid_o),
      .ftab_wr_half_o      (ftab_wr_half_o),
      .ftab_wr_addr_o      (ftab_wr_addr_o),
      .ftab_wr_data_o      (ftab_wr_data_o),
      .table_valid_o       (table_valid_o),
      .table_ready_i       (table_ready_i),
      .table_o             (table_token),
      .table_release_i     (table_release_i),
      .table_release_half_i(table_release_half_i),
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
      .comb_wr_last_i      (comb_wr_last_i),
      .comb_wr_done_valid_o(comb_wr_done_valid_o),
      .comb_wr_done_error_o(comb_wr_done_error_o),
      .res_valid_i         (res_valid_i),
      .res_ready_o         (res_ready_o),
      .res_i               (res_beat),
      .enc_ftab_wr_valid_o (enc_ftab_wr_valid_o),
      .enc_ftab_wr_addr_o  (enc_ftab_wr_addr_o),
      .enc_ftab_wr_data_o  (enc_ftab_wr_data_o),
      .enc_job_valid_o     (enc_job_valid_o),
      .enc_job_ready_i     (enc_job_ready_i),
      .enc_job_o           (enc_job),
      .enc_done_valid_i    (enc_done_valid_i),
      .enc_done_ready_o    (enc_done_ready_o),
      .enc_done_i          (enc_done)
  );

endmodule
