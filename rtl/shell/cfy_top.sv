// ============================================================================
// cfy_top.sv : polar codec top level
// ============================================================================

`include "cfy_assert.svh"

module cfy_top
  import cfy_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,

  // APB4 slave
  input  logic [APB_ADDR_W-1:0]     paddr_i,
  input  logic                      psel_i,
  input  logic                      penable_i,
  input  logic                      pwrite_i,
  input  logic [APB_DATA_W-1:0]     pwdata_i,
  input  logic [APB_DATA_W/8-1:0]   pstrb_i,
  input  logic [2:0]                pprot_i,
  output logic [APB_DATA_W-1:0]     prdata_o,
  output logic                      pready_o,
  output logic                      pslverr_o,

  // AXI4 master
  output logic [AXI_ID_W-1:0]       m_axi_awid_o,
  output logic [AXI_ADDR_W-1:0]     m_axi_awaddr_o,
  output logic [AXI_LEN_W-1:0]      m_axi_awlen_o,
  output logic [2:0]                m_axi_awsize_o,
  output logic [1:0]                m_axi_awburst_o,
  output logic                      m_axi_awvalid_o,
  input  logic                      m_axi_awready_i,
  output logic [AXI_DATA_W-1:0]     m_axi_wdata_o,
  output logic [AXI_STRB_W-1:0]     m_axi_wstrb_o,
  output logic                      m_axi_wlast_o,
  output logic                      m_axi_wvalid_o,
  input  logic                      m_axi_wready_i,
  input  logic [AXI_ID_W-1:0]       m_axi_bid_i,
  input  logic [1:0]                m_axi_bresp_i,
  input  logic                      m_axi_bvalid_i,
  output logic                      m_axi_bready_o,
  output logic [AXI_ID_W-1:0]       m_axi_arid_o,
  output logic [AXI_ADDR_W-1:0]     m_axi_araddr_o,
  output logic [AXI_LEN_W-1:0]      m_axi_arlen_o,
  output logic [2:0]                m_axi_arsize_o,
  output logic [1:0]                m_axi_arburst_o,
  output logic                      m_axi_arvalid_o,
  input  logic                      m_axi_arready_i,
  input  logic [AXI_ID_W-1:0]       m_axi_rid_i,
  input  logic [AXI_DATA_W-1:0]     m_axi_rdata_i,
  input  logic [1:0]                m_axi_rresp_i,
  input  logic                      m_axi_rlast_i,
  input  logic                      m_axi_rvalid_i,
  output logic                      m_axi_rready_o,

  // LLR stream
  input  logic [LLR_TDATA_W-1:0]    s_llr_tdata_i,
  input  logic                      s_llr_tlast_i,
  input  logic [LLR_TUSER_W-1:0]    s_llr_tuser_i,
  input  logic                      s_llr_tvalid_i,
  output logic                      s_llr_tready_o,

  // Encoder input stream
  input  logic [ENC_TDATA_W-1:0]    s_enc_tdata_i,
  input  logic [ENC_TKEEP_W-1:0]    s_enc_tkeep_i,
  input  logic                      s_enc_tlast_i,
  input  logic                      s_enc_tvalid_i,
  output logic                      s_enc_tready_o,

  // Encoder output stream
  output logic [ENC_TDATA_W-1:0]    m_enc_tdata_o,
  output logic [ENC_TKEEP_W-1:0]    m_enc_tkeep_o,
  output logic                      m_enc_tlast_o,
  output logic                      m_enc_tvalid_o,
  input  logic                      m_enc_tready_i,

  output logic                      irq_o
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_n;

  cfy_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  // regs and jobq
  ring_cfg_t             dec_ring;
  ring_cfg_t             enc_ring;
  ring_state_t           dec_state;
  ring_state_t           enc_state;
  job_defaults_t         defaults;
  logic                  abort_req_valid;
  logic [RING_IDX_W-1:0] abort_req_index;
  event_t                events;
  logic                  dec_busy;
  logic                  enc_busy;

  // abort broadcast
  logic                  abort_valid;
  logic [TAG_W-1:0]      abort_tag;

  // candidates and banks
  logic                  cand_valid;
  logic                  cand_ready;
  cand_token_t           cand;
  logic                  bank_valid;
  logic                  bank_ready;
  bank_token_t           bank;

  // frozen-set table
  logic                  ftab_wr_valid;
  logic                  ftab_wr_half;
  logic [FTAB_ROW_W-1:0] ftab_wr_addr;
  logic [AXI_DATA_W-1:0] ftab_wr_data;
  logic                  table_valid;
  logic                  table_ready;
  table_token_t          table_token;
  logic                  table_release;
  logic                  table_release_half;

  // combining buffer traffic
  logic                  comb_rd_req_valid;
  logic                  comb_rd_req_ready;
  logic [AXI_ADDR_W-1:0] comb_rd_req_addr;
  logic [7:0]            comb_rd_req_beats;
  logic                  comb_rd_valid;
  logic                  comb_rd_ready;
  logic [AXI_DATA_W-1:0] comb_rd_data;
  logic                  comb_rd_last;
  logic                  comb_rd_error;
  logic                  comb_wr_req_valid;
  logic                  comb_wr_req_ready;
  logic [AXI_ADDR_W-1:0] comb_wr_req_addr;
  logic [7:0]            comb_wr_req_beats;
  logic                  comb_wr_valid;
  logic                  comb_wr_ready;
  logic [AXI_DATA_W-1:0] comb_wr_data;
  logic                  comb_wr_last;
  logic                  comb_wr_done_valid;
  logic                  comb_wr_done_error;

  // results
  logic                  res_valid;
  logic                  res_ready;
  result_beat_t          res_beat;

  // encoder
  logic                  enc_ftab_wr_valid;
  logic [FTAB_ROW_W-1:0] enc_ftab_wr_addr;
  logic [AXI_DATA_W-1:0] enc_ftab_wr_data;
  logic                  enc_job_valid;
  logic                  enc_job_ready;
  enc_job_t              enc_job;
  logic                  enc_done_valid;
  logic                  enc_done_ready;
  enc_done_t             enc_done;

  // bank read by pre-computation
  logic                             pcms_start;
  logic                             pcms_start_bank;
  logic [N_LOG2_W-1:0]              pcms_start_n_log2;
  logic                             pcms_done;
  logic                             bank_rd_valid;
  logic                             bank_rd_bank;
  logic [POS_W-5:0]                 bank_rd_lo_row;
  logic [POS_W-5:0]                 bank_rd_hi_row;
  logic [PCMS_PAIRS-1:0][LLR_W-1:0] bank_rd_lo;
  logic [PCMS_PAIRS-1:0][LLR_W-1:0] bank_rd_hi;
  logic                             bank_release;
  logic                             bank_release_id;
  logic                             l1_wr_valid;
  l1_write_t                        l1_wr;

  // decode core control
  logic                             cand_start;
  core_cfg_t                        core_cfg;
  logic                             path_ready;
  logic                             sym_req_valid;
  logic [SYM_W-1:0]                 sym_req_symbol;
  logic [MMAX-1:0]                  sym_frozen;
  logic                             sym_all_frozen;
  logic [LEVELS-1:0]                sym_node_fast;
  node_class_e [LEVELS-1:0]         sym_node_class;
  logic                             psum_req_valid;
  logic [LEVEL_W-1:0]               psum_req_level;
  logic [POS_W-1:0]                 psum_req_base;
  logic [LANES-1:0]                 psum_lanes;
  logic                             psum_l1_req_valid;
  logic [POS_W-1:0]                 psum_l1_lo_base;
  logic [POS_W-1:0]                 psum_l1_hi_base;
  logic [LANES-1:0]                 psum_l1_lo;
  logic [LANES-1:0]                 psum_l1_hi;
  logic                             level_written;
  logic [LEVEL_W-1:0]               level_written_level;
  logic [LMAX-1:0][LEVELS-1:0][SLOT_W-1:0] rd_ptr;
  logic                             frozen_valid;
  logic [SYM_W-1:0]                 frozen_symbol;
  logic                             apply_valid;
  logic [LMAX-1:0][SLOT_W-1:0]      apply_source;
  logic [LMAX-1:0][HYP_W-1:0]       apply_hyp;
  logic [LMAX-1:0]                  apply_active;

  // seq, mpu and lmem
  logic                             op_valid;
  logic                             op_func;
  logic                             op_leaf;
  sym_info_t                        op_info;
  logic                             op_group_en;
  logic [L1_GROUP_W-1:0]            op_group;
  logic                             op_l1;
  logic                             op_l1_right;
  logic                             op_l1_hi16;
  logic [L1_ROW_W-1:0]              op_l1_lo_row;
  logic [L1_ROW_W-1:0]              op_l1_hi_row;
  logic [LEVEL_W-1:0]               op_rd_level;
  logic [LL_ROW_W-1:0]              op_rd_lo_row;
  logic [LL_ROW_W-1:0]              op_rd_hi_row;
  logic                             op_fold;
  logic [LANE_LOG2_W-1:0]           op_fold_log2;
  logic                             op_wr;
  logic                             op_wr_bank;
  logic [LL_ROW_W-1:0]              op_wr_row;
  logic                             op_pre;
  logic                             op_pass;
  logic                             ahead_valid;
  logic                             ahead_wr;
  logic                             ahead_wr_bank;
  logic [LL_ROW_W-1:0]              ahead_wr_row;
  logic                             ahead_leaf;
  sym_info_t                        ahead_info;
  logic [LANE_LOG2_W-1:0]           ahead_size_log2;
  msg_t [LANES-1:0]                 pu_out;
  msg_t [LANES-1:0]                 opnd_a;
  msg_t [LANES-1:0]                 opnd_b;
  logic [LANES-1:0]                 opnd_beta;

  // costs, screening and pruning
  logic                             cost_valid;
  cost_t [LMAX-1:0][HYP_MAX-1:0]    cost;
  sym_info_t                        cost_info;
  logic [LMAX-1:0][SLOT_W-1:0]      slot_of_pos;
  logic                             surv_valid;
  survivor_t [LMAX-1:0]             surv;
  sym_info_t                        surv_info;
  pm_t [LMAX-1:0]                   pm;
  logic [OFFSET_W-1:0]              offset;

  // candidate end, selection and early termination
  logic                             end_valid;
  end_kind_e                        end_kind;
  cand_status_e                     end_status;
  logic                             early_term;
  logic [OFFSET_W-1:0]              early_term_offset;
  logic                             sel_valid;
  logic [SLOT_W-1:0]                sel_position;
  logic                             sel_pass;

  // fast nodes
  logic                             node_start;
  node_class_e                      node_kind;
  logic [LEVEL_W-1:0]               node_level;
  logic [NODE_SIZE_W-1:0]           node_size_log2;
  logic [POS_W-1:0]                 node_base;
  logic                             node_last;
  logic                             cap_valid;
  logic                             cap_last;
  logic [POS_W-1:0]                 cap_elem;
  logic [LANE_IDX_W-1:0]            cap_lane_lo;
  logic [LANE_LOG2_W-1:0]           cap_width_log2;
  logic                             node_done;
  logic                             node_psum_done;
  logic                             node_busy;
  logic                             node_step_valid;
  sym_info_t                        node_step_info;
  pm_t [LMAX-1:0]                   node_step_upd_cost;
  cost_t [LMAX-1:0][1:0]            node_step_cost;
  logic                             stage_valid;
  node_stage_t                      stage;
  logic                             stage_path_taken;
  logic                             stage_crc_taken;

  // screening to pruning
  logic                             scr_valid;
  cost_t [LMAX-1:0][HYP_MAX-1:0]    scr_cost;
  logic [LMAX-1:0][HYP_MAX-1:0]     scr_hyp_valid;
  sym_info_t                        scr_info;
  logic [LMAX-1:0]                  pos_active;

  // ==========================================================================
  // Registers
  // ==========================================================================

  cfy_regs u_regs (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .paddr_i         (paddr_i),
    .psel_i          (psel_i),
    .penable_i       (penable_i),
    .pwrite_i        (pwrite_i),
    .pwdata_i        (pwdata_i),
    .pstrb_i         (pstrb_i),
    .pprot_i         (pprot_i),
    .prdata_o        (prdata_o),
    .pready_o        (pready_o),
    .pslverr_o       (pslverr_o),
    .dec_ring_o      (dec_ring),
    .enc_ring_o      (enc_ring),
    .dec_state_i     (dec_state),
    .enc_state_i     (enc_state),
    .defaults_o      (defaults),
    .abort_valid_o   (abort_req_valid),
    .abort_index_o   (abort_req_index),
    .events_i        (events),
    .dec_busy_i      (dec_busy),
    .enc_busy_i      (enc_busy),
    .irq_o           (irq_o)
  );

  // ==========================================================================
  // Job queue and AXI master
  // ==========================================================================

  cfy_jobq u_jobq (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .dec_ring_i           (dec_ring),
    .enc_ring_i           (enc_ring),
    .dec_state_o          (dec_state),
    .enc_state_o          (enc_state),
    .defaults_i           (defaults),
    .abort_req_valid_i    (abort_req_valid),
    .abort_req_index_i    (abort_req_index),
    .events_o             (events),
    .dec_busy_o           (dec_busy),
    .enc_busy_o           (enc_busy),
    .m_axi_awid_o         (m_axi_awid_o),
    .m_axi_awaddr_o       (m_axi_awaddr_o),
    .m_axi_awlen_o        (m_axi_awlen_o),
    .m_axi_awsize_o       (m_axi_awsize_o),
    .m_axi_awburst_o      (m_axi_awburst_o),
    .m_axi_awvalid_o      (m_axi_awvalid_o),
    .m_axi_awready_i      (m_axi_awready_i),
    .m_axi_wdata_o        (m_axi_wdata_o),
    .m_axi_wstrb_o        (m_axi_wstrb_o),
    .m_axi_wlast_o        (m_axi_wlast_o),
    .m_axi_wvalid_o       (m_axi_wvalid_o),
    .m_axi_wready_i       (m_axi_wready_i),
    .m_axi_bid_i          (m_axi_bid_i),
    .m_axi_bresp_i        (m_axi_bresp_i),
    .m_axi_bvalid_i       (m_axi_bvalid_i),
    .m_axi_bready_o       (m_axi_bready_o),
    .m_axi_arid_o         (m_axi_arid_o),
    .m_axi_araddr_o       (m_axi_araddr_o),
    .m_axi_arlen_o        (m_axi_arlen_o),
    .m_axi_arsize_o       (m_axi_arsize_o),
    .m_axi_arburst_o      (m_axi_arburst_o),
    .m_axi_arvalid_o      (m_axi_arvalid_o),
    .m_axi_arready_i      (m_axi_arready_i),
    .m_axi_rid_i          (m_axi_rid_i),
    .m_axi_rdata_i        (m_axi_rdata_i),
    .m_axi_rresp_i        (m_axi_rresp_i),
    .m_axi_rlast_i        (m_axi_rlast_i),
    .m_axi_rvalid_i       (m_axi_rvalid_i),
    .m_axi_rready_o       (m_axi_rready_o),
    .abort_valid_o        (abort_valid),
    .abort_tag_o          (abort_tag),
    .cand_valid_o         (cand_valid),
    .cand_ready_i         (cand_ready),
    .cand_o               (cand),
    .ftab_wr_valid_o      (ftab_wr_valid),
    .ftab_wr_half_o       (ftab_wr_half),
    .ftab_wr_addr_o       (ftab_wr_addr),
    .ftab_wr_data_o       (ftab_wr_data),
    .table_valid_o        (table_valid),
    .table_ready_i        (table_ready),
    .table_o              (table_token),
    .table_release_i      (table_release),
    .table_release_half_i (table_release_half),
    .comb_rd_req_valid_i  (comb_rd_req_valid),
    .comb_rd_req_ready_o  (comb_rd_req_ready),
    .comb_rd_req_addr_i   (comb_rd_req_addr),
    .comb_rd_req_beats_i  (comb_rd_req_beats),
    .comb_rd_valid_o      (comb_rd_valid),
    .comb_rd_ready_i      (comb_rd_ready),
    .comb_rd_data_o       (comb_rd_data),
    .comb_rd_last_o       (comb_rd_last),
    .comb_rd_error_o      (comb_rd_error),
    .comb_wr_req_valid_i  (comb_wr_req_valid),
    .comb_wr_req_ready_o  (comb_wr_req_ready),
    .comb_wr_req_addr_i   (comb_wr_req_addr),
    .comb_wr_req_beats_i  (comb_wr_req_beats),
    .comb_wr_valid_i      (comb_wr_valid),
    .comb_wr_ready_o      (comb_wr_ready),
    .comb_wr_data_i       (comb_wr_data),
    .comb_wr_last_i       (comb_wr_last),
    .comb_wr_done_valid_o (comb_wr_done_valid),
    .comb_wr_done_error_o (comb_wr_done_error),
    .res_valid_i          (res_valid),
    .res_ready_o          (res_ready),
    .res_i                (res_beat),
    .enc_ftab_wr_valid_o  (enc_ftab_wr_valid),
    .enc_ftab_wr_addr_o   (enc_ftab_wr_addr),
    .enc_ftab_wr_data_o   (enc_ftab_wr_data),
    .enc_job_valid_o      (enc_job_valid),
    .enc_job_ready_i      (enc_job_ready),
    .enc_job_o            (enc_job),
    .enc_done_valid_i     (enc_done_valid),
    .enc_done_ready_o     (enc_done_ready),
    .enc_done_i           (enc_done)
  );

  // ==========================================================================
  // Front end
  // ==========================================================================

  cfy_llrin u_llrin (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .s_llr_tdata_i        (s_llr_tdata_i),
    .s_llr_tlast_i        (s_llr_tlast_i),
    .s_llr_tuser_i        (s_llr_tuser_i),
    .s_llr_tvalid_i       (s_llr_tvalid_i),
    .s_llr_tready_o       (s_llr_tready_o),
    .cand_valid_i         (cand_valid),
    .cand_ready_o         (cand_ready),
    .cand_i               (cand),
    .abort_valid_i        (abort_valid),
    .abort_tag_i          (abort_tag),
    .comb_rd_req_valid_o  (comb_rd_req_valid),
    .comb_rd_req_ready_i  (comb_rd_req_ready),
    .comb_rd_req_addr_o   (comb_rd_req_addr),
    .comb_rd_req_beats_o  (comb_rd_req_beats),
    .comb_rd_valid_i      (comb_rd_valid),
    .comb_rd_ready_o      (comb_rd_ready),
    .comb_rd_data_i       (comb_rd_data),
    .comb_rd_last_i       (comb_rd_last),
    .comb_rd_error_i      (comb_rd_error),
    .comb_wr_req_valid_o  (comb_wr_req_valid),
    .comb_wr_req_ready_i  (comb_wr_req_ready),
    .comb_wr_req_addr_o   (comb_wr_req_addr),
    .comb_wr_req_beats_o  (comb_wr_req_beats),
    .comb_wr_valid_o      (comb_wr_valid),
    .comb_wr_ready_i      (comb_wr_ready),
    .comb_wr_data_o       (comb_wr_data),
    .comb_wr_last_o       (comb_wr_last),
    .comb_wr_done_valid_i (comb_wr_done_valid),
    .comb_wr_done_error_i (comb_wr_done_error),
    .bank_valid_o         (bank_valid),
    .bank_ready_i         (bank_ready),
    .bank_o               (bank),
    .bank_rd_valid_i      (bank_rd_valid),
    .bank_rd_bank_i       (bank_rd_bank),
    .bank_rd_lo_row_i     (bank_rd_lo_row),
    .bank_rd_hi_row_i     (bank_rd_hi_row),
    .bank_rd_lo_o         (bank_rd_lo),
    .bank_rd_hi_o         (bank_rd_hi),
    .bank_release_i       (bank_release),
    .bank_release_id_i    (bank_release_id)
  );

  cfy_pcms u_pcms (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .start_i           (pcms_start),
    .start_bank_i      (pcms_start_bank),
    .start_n_log2_i    (pcms_start_n_log2),
    .done_o            (pcms_done),
    .bank_rd_valid_o   (bank_rd_valid),
    .bank_rd_bank_o    (bank_rd_bank),
    .bank_rd_lo_row_o  (bank_rd_lo_row),
    .bank_rd_hi_row_o  (bank_rd_hi_row),
    .bank_rd_lo_i      (bank_rd_lo),
    .bank_rd_hi_i      (bank_rd_hi),
    .bank_release_o    (bank_release),
    .bank_release_id_o (bank_release_id),
    .l1_wr_valid_o     (l1_wr_valid),
    .l1_wr_o           (l1_wr)
  );

  // ==========================================================================
  // Decode core
  // ==========================================================================

  cfy_seq u_seq (
    .clk_i                 (clk_i),
    .rst_ni                (rst_n),
    .bank_valid_i          (bank_valid),
    .bank_ready_o          (bank_ready),
    .bank_i                (bank),
    .table_valid_i         (table_valid),
    .table_ready_o         (table_ready),
    .table_i               (table_token),
    .table_release_o       (table_release),
    .table_release_half_o  (table_release_half),
    .abort_valid_i         (abort_valid),
    .abort_tag_i           (abort_tag),
    .pcms_start_o          (pcms_start),
    .pcms_start_bank_o     (pcms_start_bank),
    .pcms_start_n_log2_o   (pcms_start_n_log2),
    .pcms_done_i           (pcms_done),
    .cand_start_o          (cand_start),
    .core_cfg_o            (core_cfg),
    .path_ready_i          (path_ready),
    .sym_req_valid_o       (sym_req_valid),
    .sym_req_symbol_o      (sym_req_symbol),
    .sym_frozen_i          (sym_frozen),
    .sym_all_frozen_i      (sym_all_frozen),
    .sym_node_fast_i       (sym_node_fast),
    .sym_node_class_i      (sym_node_class),
    .psum_req_valid_o      (psum_req_valid),
    .psum_req_level_o      (psum_req_level),
    .psum_req_base_o       (psum_req_base),
    .psum_l1_req_valid_o   (psum_l1_req_valid),
    .psum_l1_lo_base_o     (psum_l1_lo_base),
    .psum_l1_hi_base_o     (psum_l1_hi_base),
    .level_written_o       (level_written),
    .level_written_level_o (level_written_level),
    .frozen_valid_o        (frozen_valid),
    .frozen_symbol_o       (frozen_symbol),
    .surv_valid_i          (surv_valid),
    .surv_i                (surv),
    .surv_info_i           (surv_info),
    .early_term_i          (early_term),
    .end_valid_o           (end_valid),
    .end_kind_o            (end_kind),
    .end_status_o          (end_status),
    .op_valid_o            (op_valid),
    .op_func_o             (op_func),
    .op_leaf_o             (op_leaf),
    .op_info_o             (op_info),
    .op_group_en_o         (op_group_en),
    .op_group_o            (op_group),
    .op_l1_o               (op_l1),
    .op_l1_right_o         (op_l1_right),
    .op_l1_hi16_o          (op_l1_hi16),
    .op_l1_lo_row_o        (op_l1_lo_row),
    .op_l1_hi_row_o        (op_l1_hi_row),
    .op_rd_level_o         (op_rd_level),
    .op_rd_lo_row_o        (op_rd_lo_row),
    .op_rd_hi_row_o        (op_rd_hi_row),
    .op_fold_o             (op_fold),
    .op_fold_log2_o        (op_fold_log2),
    .op_wr_o               (op_wr),
    .op_wr_bank_o          (op_wr_bank),
    .op_wr_row_o           (op_wr_row),
    .op_pre_o              (op_pre),
    .op_pass_o             (op_pass),
    .sel_valid_o           (ahead_valid),
    .sel_wr_o              (ahead_wr),
    .sel_wr_bank_o         (ahead_wr_bank),
    .sel_wr_row_o          (ahead_wr_row),
    .sel_leaf_o            (ahead_leaf),
    .sel_info_o            (ahead_info),
    .sel_size_log2_o       (ahead_size_log2),
    .node_start_o          (node_start),
    .node_kind_o           (node_kind),
    .node_level_o          (node_level),
    .node_size_log2_o      (node_size_log2),
    .node_base_o           (node_base),
    .node_last_o           (node_last),
    .cap_valid_o           (cap_valid),
    .cap_last_o            (cap_last),
    .cap_elem_o            (cap_elem),
    .cap_lane_lo_o         (cap_lane_lo),
    .cap_width_log2_o      (cap_width_log2),
    .node_done_i           (node_done),
    .node_psum_done_i      (node_psum_done),
    .node_busy_i           (node_busy)
  );

  cfy_lmem u_lmem (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .cfg_i               (core_cfg),
    .l1_wr_valid_i       (l1_wr_valid),
    .l1_wr_i             (l1_wr),
    .rd_ptr_i            (rd_ptr),
    .psum_lanes_i        (psum_lanes),
    .psum_l1_lo_i        (psum_l1_lo),
    .psum_l1_hi_i        (psum_l1_hi),
    .op_valid_i          (op_valid),
    .op_l1_i             (op_l1),
    .op_l1_right_i       (op_l1_right),
    .op_l1_hi16_i        (op_l1_hi16),
    .op_l1_lo_row_i      (op_l1_lo_row),
    .op_l1_hi_row_i      (op_l1_hi_row),
    .op_rd_level_i       (op_rd_level),
    .op_rd_lo_row_i      (op_rd_lo_row),
    .op_rd_hi_row_i      (op_rd_hi_row),
    .op_fold_i           (op_fold),
    .op_fold_log2_i      (op_fold_log2),
    .op_wr_i             (op_wr),
    .op_wr_bank_i        (op_wr_bank),
    .op_wr_row_i         (op_wr_row),
    .sel_valid_i         (ahead_valid),
    .sel_wr_i            (ahead_wr),
    .sel_wr_bank_i       (ahead_wr_bank),
    .sel_wr_row_i        (ahead_wr_row),
    .pu_out_i            (pu_out),
    .opnd_a_o            (opnd_a),
    .opnd_b_o            (opnd_b),
    .opnd_beta_o         (opnd_beta)
  );

  cfy_mpu u_mpu (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cfg_i           (core_cfg),
    .op_valid_i      (op_valid),
    .op_func_i       (op_func),
    .op_pass_i       (op_pass),
    .op_leaf_i       (op_leaf),
    .op_info_i       (op_info),
    .op_group_en_i   (op_group_en),
    .op_group_i      (op_group),
    .op_pre_i        (op_pre),
    .sel_valid_i     (ahead_valid),
    .sel_leaf_i      (ahead_leaf),
    .sel_info_i      (ahead_info),
    .sel_size_log2_i (ahead_size_log2),
    .apply_valid_i   (apply_valid),
    .apply_source_i  (apply_source),
    .apply_hyp_i     (apply_hyp),
    .apply_active_i  (apply_active),
    .opnd_a_i        (opnd_a),
    .opnd_b_i        (opnd_b),
    .opnd_beta_i     (opnd_beta),
    .pu_out_o        (pu_out),
    .cost_valid_o    (cost_valid),
    .cost_o          (cost),
    .cost_info_o     (cost_info)
  );

  cfy_node u_node (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .cand_start_i       (cand_start),
    .cfg_i              (core_cfg),
    .node_start_i       (node_start),
    .node_kind_i        (node_kind),
    .node_level_i       (node_level),
    .node_size_log2_i   (node_size_log2),
    .node_base_i        (node_base),
    .node_last_i        (node_last),
    .slot_of_pos_i      (slot_of_pos),
    .pos_active_i       (pos_active),
    .cap_valid_i        (cap_valid),
    .cap_last_i         (cap_last),
    .cap_elem_i         (cap_elem),
    .cap_lane_lo_i      (cap_lane_lo),
    .cap_width_log2_i   (cap_width_log2),
    .pu_out_i           (pu_out),
    .step_valid_o       (node_step_valid),
    .step_info_o        (node_step_info),
    .step_upd_cost_o    (node_step_upd_cost),
    .step_cost_o        (node_step_cost),
    .surv_valid_i       (surv_valid),
    .surv_i             (surv),
    .surv_info_i        (surv_info),
    .node_done_o        (node_done),
    .node_busy_o        (node_busy),
    .stage_valid_o      (stage_valid),
    .stage_o            (stage),
    .stage_path_taken_i (stage_path_taken),
    .stage_crc_taken_i  (stage_crc_taken)
  );

  cfy_mask u_mask (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .cand_start_i      (cand_start),
    .cfg_i             (core_cfg),
    .ftab_wr_valid_i   (ftab_wr_valid),
    .ftab_wr_half_i    (ftab_wr_half),
    .ftab_wr_addr_i    (ftab_wr_addr),
    .ftab_wr_data_i    (ftab_wr_data),
    .sym_req_valid_i   (sym_req_valid),
    .sym_req_symbol_i  (sym_req_symbol),
    .sym_frozen_o      (sym_frozen),
    .sym_all_frozen_o  (sym_all_frozen),
    .sym_node_fast_o   (sym_node_fast),
    .sym_node_class_o  (sym_node_class),
    .cost_valid_i      (cost_valid),
    .cost_i            (cost),
    .cost_info_i       (cost_info),
    .slot_of_pos_i     (slot_of_pos),
    .pos_active_i      (pos_active),
    .scr_valid_o       (scr_valid),
    .scr_cost_o        (scr_cost),
    .scr_hyp_valid_o   (scr_hyp_valid),
    .scr_info_o        (scr_info)
  );

  cfy_lpn u_lpn (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cand_start_i    (cand_start),
    .cfg_i           (core_cfg),
    .scr_valid_i     (scr_valid),
    .scr_cost_i      (scr_cost),
    .scr_hyp_valid_i (scr_hyp_valid),
    .scr_info_i      (scr_info),
    .node_valid_i    (node_step_valid),
    .node_info_i     (node_step_info),
    .node_upd_cost_i (node_step_upd_cost),
    .node_cost_i     (node_step_cost),
    .pos_active_o    (pos_active),
    .surv_valid_o    (surv_valid),
    .surv_o          (surv),
    .surv_info_o     (surv_info),
    .pm_o            (pm),
    .offset_o        (offset)
  );

  cfy_path u_path (
    .clk_i                 (clk_i),
    .rst_ni                (rst_n),
    .cand_start_i          (cand_start),
    .cfg_i                 (core_cfg),
    .path_ready_o          (path_ready),
    .surv_valid_i          (surv_valid),
    .surv_i                (surv),
    .surv_info_i           (surv_info),
    .pm_i                  (pm),
    .offset_i              (offset),
    .early_term_offset_i   (early_term_offset),
    .frozen_valid_i        (frozen_valid),
    .frozen_symbol_i       (frozen_symbol),
    .level_written_i       (level_written),
    .level_written_level_i (level_written_level),
    .psum_req_valid_i      (psum_req_valid),
    .psum_req_level_i      (psum_req_level),
    .psum_req_base_i       (psum_req_base),
    .psum_lanes_o          (psum_lanes),
    .psum_l1_req_valid_i   (psum_l1_req_valid),
    .psum_l1_lo_base_i     (psum_l1_lo_base),
    .psum_l1_hi_base_i     (psum_l1_hi_base),
    .psum_l1_lo_o          (psum_l1_lo),
    .psum_l1_hi_o          (psum_l1_hi),
    .slot_of_pos_o         (slot_of_pos),
    .rd_ptr_o              (rd_ptr),
    .apply_valid_o         (apply_valid),
    .apply_source_o        (apply_source),
    .apply_hyp_o           (apply_hyp),
    .apply_active_o        (apply_active),
    .sel_valid_i           (sel_valid),
    .sel_position_i        (sel_position),
    .sel_pass_i            (sel_pass),
    .end_valid_i           (end_valid),
    .end_kind_i            (end_kind),
    .end_status_i          (end_status),
    .res_valid_o           (res_valid),
    .res_ready_i           (res_ready),
    .res_o                 (res_beat),
    .stage_valid_i         (stage_valid),
    .stage_i               (stage),
    .stage_path_taken_o    (stage_path_taken),
    .node_psum_done_o      (node_psum_done)
  );

  cfy_crc u_crc (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .cand_start_i   (cand_start),
    .cfg_i          (core_cfg),
    .surv_valid_i   (surv_valid),
    .surv_i         (surv),
    .surv_info_i    (surv_info),
    .pm_i           (pm),
    .offset_i       (offset),
    .early_term_o        (early_term),
    .early_term_offset_o (early_term_offset),
    .sel_valid_o    (sel_valid),
    .sel_position_o (sel_position),
    .sel_pass_o     (sel_pass),
    .stage_valid_i       (stage_valid),
    .stage_i             (stage),
    .stage_crc_taken_o   (stage_crc_taken)
  );

  // ==========================================================================
  // Encoder
  // ==========================================================================

  cfy_enc u_enc (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .s_enc_tdata_i   (s_enc_tdata_i),
    .s_enc_tkeep_i   (s_enc_tkeep_i),
    .s_enc_tlast_i   (s_enc_tlast_i),
    .s_enc_tvalid_i  (s_enc_tvalid_i),
    .s_enc_tready_o  (s_enc_tready_o),
    .m_enc_tdata_o   (m_enc_tdata_o),
    .m_enc_tkeep_o   (m_enc_tkeep_o),
    .m_enc_tlast_o   (m_enc_tlast_o),
    .m_enc_tvalid_o  (m_enc_tvalid_o),
    .m_enc_tready_i  (m_enc_tready_i),
    .ftab_wr_valid_i (enc_ftab_wr_valid),
    .ftab_wr_addr_i  (enc_ftab_wr_addr),
    .ftab_wr_data_i  (enc_ftab_wr_data),
    .job_valid_i     (enc_job_valid),
    .job_ready_o     (enc_job_ready),
    .job_i           (enc_job),
    .done_valid_o    (enc_done_valid),
    .done_ready_i    (enc_done_ready),
    .done_o          (enc_done)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // cfy_seq_sched captures a fast-node chunk a fixed three cycles after its
  // op, by its own count of the cfy_mpu stages. In the capture cycle the PU
  // output register must hold that op's result: the op was issued three
  // cycles before, was no pre-decision op, no look-ahead select took its
  // execute stage, and a level-1 lane group covers the captured lanes.
`ifdef CFY_ASSERT_ENABLED
  localparam int unsigned CAPTURE_DELAY = 3;

  logic [31:0] capture_first_group;
  logic [31:0] capture_last_group;

  assign capture_first_group = 32'(cap_lane_lo) >> L1_LANE_LOG2;
  assign capture_last_group  = (32'(cap_lane_lo) + (32'd1 << cap_width_log2) - 32'd1)
                               >> L1_LANE_LOG2;

  `CFY_ASSERT_CLK(a_capture_op, clk_i, rst_n,
                  cap_valid |-> $past(op_valid, CAPTURE_DELAY) && !$past(op_pre, CAPTURE_DELAY))
  `CFY_ASSERT_CLK(a_capture_no_select, clk_i, rst_n,
                  cap_valid |-> !$past(ahead_valid, CAPTURE_DELAY - 1))
  `CFY_ASSERT_CLK(a_capture_group, clk_i, rst_n,
                  cap_valid && $past(op_group_en, CAPTURE_DELAY)
                  |-> capture_first_group == 32'($past(op_group, CAPTURE_DELAY))
                      && capture_last_group == 32'($past(op_group, CAPTURE_DELAY)))
`endif

endmodule
