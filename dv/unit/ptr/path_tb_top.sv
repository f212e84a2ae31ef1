// ============================================================================
// path_tb_top.sv : path bookkeeping and CRC under test
// ============================================================================

module path_tb_top
  import cfy_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    cand_start_i,
    input  logic      [   N_LOG2_W-1:0]             cfg_n_log2_i,
    input  logic      [   L_LOG2_W-1:0]             cfg_l_log2_i,
    input  logic      [   M_LOG2_W-1:0]             cfg_m_log2_i,
    input  logic      [        K_W-1:0]             cfg_k_i,
    input  logic      [  CRC_LEN_W-1:0]             cfg_crc_len_i,
    input  logic      [      CRC_W-1:0]             cfg_crc_poly_i,
    input  logic      [      CRC_W-1:0]             cfg_crc_init_i,
    input  logic      [       ID_W-1:0]             cfg_id_i,
    input  logic      [   OFFSET_W-1:0]             cfg_et_threshold_i,
    input  logic      [      TAG_W-1:0]             cfg_tag_i,
    input  logic      [ CAND_IDX_W-1:0]             cfg_index_i,
    input  logic                                    cfg_comb_updated_i,
    output logic                                    path_ready_o,
    input  logic                                    surv_valid_i,
    input  survivor_t [       LMAX-1:0]             surv_i,
    input  logic      [      SYM_W-1:0]             surv_symbol_i,
    input  logic      [       MMAX-1:0]             surv_frozen_i,
    input  logic                                    surv_all_frozen_i,
    input  logic                                    surv_last_i,
    input  logic                                    surv_node_i,
    input  logic                                    surv_node_end_i,
    input  logic      [       LMAX-1:0][  PM_W-1:0] pm_i,
    input  logic      [   OFFSET_W-1:0]             offset_i,
    input  logic                                    frozen_valid_i,
    input  logic      [      SYM_W-1:0]             frozen_symbol_i,
    input  logic                                    level_written_i,
    input  logic      [    LEVEL_W-1:0]             level_written_level_i,
    input  logic                                    psum_req_valid_i,
    input  logic      [    LEVEL_W-1:0]             psum_req_level_i,
    input  logic      [      POS_W-1:0]             psum_req_base_i,
    output logic      [      LANES-1:0]             psum_lanes_o,
    input  logic                                    psum_l1_req_valid_i,
    input  logic      [      POS_W-1:0]             psum_l1_lo_base_i,
    input  logic      [      POS_W-1:0]             psum_l1_hi_base_i,
    output logic      [      LANES-1:0]             psum_l1_lo_o,
    output logic      [      LANES-1:0]             psum_l1_hi_o,
    output logic      [       LMAX-1:0][SLOT_W-1:0] slot_of_pos_o,
    input  logic                                    stage_valid_i,
    input  logic      [            2:0]             stage_kind_i,
    input  logic      [    LEVEL_W-1:0]             stage_level_i,
    input  logic      [NODE_SIZE_W-1:0]             stage_size_log2_i,
    input  logic      [      POS_W-1:0]             stage_base_i,
    input  logic                                    stage_last_i,
    input  logic      [       LMAX-1:0]             stage_active_i,
    input  logic      [       LMAX-1:0][SLOT_W-1:0] stage_origin_i,
    input  logic      [       LMAX-1:0][ LANES-1:0] stage_u_i,
    input  logic      [       LMAX-1:0][ LANES-1:0] stage_x_i,
    output logic                                    stage_path_taken_o,
    output logic                                    stage_crc_taken_o,
    output logic                                    node_psum_done_o,
    output logic      [       LMAX-1:0][ CRC_W-1:0] crc_state_o,
    input  logic                                    end_valid_i,
    input  logic      [            1:0]             end_kind_i,
    input  logic      [            3:0]             end_status_i,
    output logic                                    early_term_o,
    output logic                                    sel_valid_o,
    output logic                                    res_valid_o,
    input  logic                                    res_ready_i,
    output logic      [ AXI_DATA_W-1:0]             res_data_o,
    output logic                                    res_record_o,
    output logic                                    res_last_o
);

  core_cfg_t                                         cfg;
  survivor_t    [  LMAX-1:0]                         surv;
  sym_info_t                                         info;
  logic         [  LMAX-1:0][LEVELS-1:0][SLOT_W-1:0] rd_ptr;
  logic         [SLOT_W-1:0]                         sel_position;
  logic                                              sel_pass;
  result_beat_t                                      res;
  node_stage_t                                       stage;

  always_comb begin
    cfg              = '0;
    cfg.n_log2       = cfg_n_log2_i;
    cfg.l_log2       = cfg_l_log2_i;
    cfg.m_log2       = cfg_m_log2_i;
    cfg.k            = cfg_k_i;
    cfg.crc_len      = cfg_crc_len_i;
    cfg.crc_poly     = cfg_crc_poly_i;
    cfg.crc_init     = cfg_crc_init_i;
    cfg.id           = cfg_id_i;
    cfg.et_threshold = cfg_et_threshold_i;
    cfg.tag          = cfg_tag_i;
    cfg.index        = cfg_index_i;
    cfg.comb_updated = cfg_comb_updated_i;
    for (int i = 0; i < LMAX; i++) surv[i] = surv_i[i];
    info.symbol     = surv_symbol_i;
    info.frozen     = surv_frozen_i;
    info.all_frozen = surv_all_frozen_i;
    info.last       = surv_last_i;
    info.node       = surv_node_i;
    info.node_end   = surv_node_end_i;
    stage.kind      = node_class_e'(stage_kind_i);
    stage.level     = stage_level_i;
    stage.size_log2 = stage_size_log2_i;
    stage.base      = stage_base_i;
    stage.last      = stage_last_i;
    stage.active    = stage_active_i;
    stage.origin    = stage_origin_i;
    stage.u         = stage_u_i;
    stage.x         = stage_x_i;
  end

  logic [cfy_pkg::OFFSET_W-1:0]                      early_term_offset;

  // Decision by slot for the look-ahead, not read here
  logic                                              apply_valid;
  logic [    cfy_pkg::LMAX-1:0][cfy_pkg::SLOT_W-1:0] apply_source;
  logic [    cfy_pkg::LMAX-1:0][ cfy_pkg::HYP_W-1:0] apply_hyp;
  logic [    cfy_pkg::LMAX-1:0]                      apply_active;
  logic                                              unused_apply;

  assign unused_apply = ^{apply_valid, apply_source, apply_hyp, apply_active};

  cfy_path u_path (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cand_start_i         (cand_start_i),
      .cfg_i                (cfg),
      .path_ready_o         (path_ready_o),
      .surv_valid_i         (surv_valid_i),
      .surv_i               (surv),
      .surv_info_i          (info),
      .pm_i                 (pm_i),
      .offset_i             (offset_i),
      .early_term_offset_i  (early_term_offset),
      .frozen_valid_i       (frozen_valid_i),
      .frozen_symbol_i      (frozen_symbol_i),
      .level_written_i      (level_written_i),
      .level_written_level_i(level_written_level_i),
      .psum_req_valid_i     (psum_req_valid_i),
      .psum_req_level_i     (psum_req_level_i),
      .psum_req_base_i      (psum_req_base_i),
      .psum_lanes_o         (psum_lanes_o),
      .psum_l1_req_valid_i  (psum_l1_req_valid_i),
      .psum_l1_lo_base_i    (psum_l1_lo_base_i),
      .psum_l1_hi_base_i    (psum_l1_hi_base_i),
      .psum_l1_lo_o         (psum_l1_lo_o),
      .psum_l1_hi_o         (psum_l1_hi_o),
      .slot_of_pos_o        (slot_of_pos_o),
      .rd_ptr_o             (rd_ptr),
      .apply_valid_o        (apply_valid),
      .apply_source_o       (apply_source),
      .apply_hyp_o          (apply_hyp),
      .apply_active_o       (apply_active),
      .stage_valid_i        (stage_valid_i),
      .stage_i              (stage),
      .stage_path_taken_o   (stage_path_taken_o),
      .node_psum_done_o     (node_psum_done_o),
      .sel_valid_i          (sel_valid_o),
      .sel_position_i       (sel_position),
      .sel_pass_i           (sel_pass),
      .end_valid_i          (end_valid_i),
      .end_kind_i           (end_kind_e'(end_kind_i)),
      .end_status_i         (cand_status_e'(end_status_i)),
      .res_valid_o          (res_valid_o),
      .res_ready_i          (res_ready_i),
      .res_o                (res)
  );

  cfy_crc u_crc (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cand_start_i       (cand_start_i),
      .cfg_i              (cfg),
      .surv_valid_i       (surv_valid_i),
      .surv_i             (surv),
      .surv_info_i        (info),
      .pm_i               (pm_i),
      .offset_i           (offset_i),
      .stage_valid_i      (stage_valid_i),
      .stage_i            (stage),
      .stage_crc_taken_o  (stage_crc_taken_o),
      .early_term_o       (early_term_o),
      .early_term_offset_o(early_term_offset),
      .sel_valid_o        (sel_valid_o),
      .sel_position_o     (sel_position),
      .sel_pass_o         (sel_pass)
  );

  assign res_data_o   = res.data;
  assign res_record_o = res.record;
  assign res_last_o   = res.last;

  // CRC registers by list position, for the bench's bit-serial reference
  assign crc_state_o  = u_crc.crc_q;

  logic unused_rd_ptr;

  assign unused_rd_ptr = ^rd_ptr;

endmodule
