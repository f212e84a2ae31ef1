// ============================================================================
// core_int_top.sv : decode core with its real units under test
// ============================================================================

`include "cfy_assert.svh"

module core_int_top
  import cfy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // candidate tokens
    input  logic                  bank_valid_i,
    output logic                  bank_ready_o,
    input  logic                  bank_id_i,
    input  logic                  table_valid_i,
    output logic                  table_ready_o,
    input  logic                  table_half_i,
    input  logic                  table_loaded_i,
    input  logic [  N_LOG2_W-1:0] n_log2_i,
    input  logic [  L_LOG2_W-1:0] l_log2_i,
    input  logic [  M_LOG2_W-1:0] m_log2_i,
    input  logic [       Q_W-1:0] q_i,
    input  logic [       K_W-1:0] k_i,
    input  logic [ CRC_LEN_W-1:0] crc_len_i,
    input  logic [     CRC_W-1:0] crc_poly_i,
    input  logic [     CRC_W-1:0] crc_init_i,
    input  logic [      ID_W-1:0] id_i,
    input  logic [  OFFSET_W-1:0] et_threshold_i,
    input  logic [     TAG_W-1:0] tag_i,
    input  logic [CAND_IDX_W-1:0] index_i,
    output logic                  table_release_o,
    output logic                  table_release_half_o,
    input  logic                  abort_valid_i,
    input  logic [     TAG_W-1:0] abort_tag_i,

    // frozen-set table writes
    input logic                  ftab_wr_valid_i,
    input logic                  ftab_wr_half_i,
    input logic [           2:0] ftab_wr_addr_i,
    input logic [AXI_DATA_W-1:0] ftab_wr_data_i,

    // pre-computation stand-in
    output logic                            pcms_start_o,
    output logic                            pcms_start_bank_o,
    output logic [  N_LOG2_W-1:0]           pcms_start_n_log2_o,
    input  logic                            pcms_done_i,
    input  logic                            l1_wr_valid_i,
    input  logic [     POS_W-2:0]           l1_wr_base_i,
    input  logic [PCMS_PAIRS-1:0][L1_W-1:0] l1_wr_f_i,
    input  logic [PCMS_PAIRS-1:0][L1_W-1:0] l1_wr_g0_i,
    input  logic [PCMS_PAIRS-1:0][L1_W-1:0] l1_wr_g1_i,

    // results
    output logic                  res_valid_o,
    input  logic                  res_ready_i,
    output logic [AXI_DATA_W-1:0] res_data_o,
    output logic                  res_record_o,
    output logic                  res_last_o,
    output logic                  end_valid_o,
    output logic [           1:0] end_kind_o,
    output logic [          23:0] cycles_o,

    // fast nodes, and pruning played by the bench when built with them
    input  logic [         3:0]                          fast_i,
    output logic                                         scr_valid_o,
    output logic [    LMAX-1:0][HYP_MAX-1:0][COST_W-1:0] scr_cost_o,
    output logic [    LMAX-1:0][HYP_MAX-1:0]             scr_hyp_valid_o,
    output logic [   SYM_W-1:0]                          scr_symbol_o,
    output logic [    MMAX-1:0]                          scr_frozen_o,
    output logic                                         scr_all_frozen_o,
    output logic                                         scr_last_o,
    output logic                                         step_valid_o,
    output logic                                         step_all_frozen_o,
    output logic                                         step_end_o,
    output logic                                         step_last_o,
    output logic [   SYM_W-1:0]                          step_symbol_o,
    output logic [    LMAX-1:0][   PM_W-1:0]             step_upd_cost_o,
    output logic [    LMAX-1:0][        1:0][COST_W-1:0] step_cost_o,
    output logic                                         cand_start_o,
    output logic                                         node_start_o,
    output logic                                         node_done_o,
    input  logic                                         lpn_surv_valid_i,
    input  logic [    LMAX-1:0]                          lpn_surv_active_i,
    input  logic [    LMAX-1:0][ SLOT_W-1:0]             lpn_surv_source_i,
    input  logic [    LMAX-1:0][  HYP_W-1:0]             lpn_surv_hyp_i,
    input  logic [   SYM_W-1:0]                          lpn_surv_symbol_i,
    input  logic [    MMAX-1:0]                          lpn_surv_frozen_i,
    input  logic                                         lpn_surv_all_frozen_i,
    input  logic                                         lpn_surv_last_i,
    input  logic                                         lpn_surv_node_i,
    input  logic                                         lpn_surv_node_end_i,
    input  logic [    LMAX-1:0][   PM_W-1:0]             lpn_pm_i,
    input  logic [OFFSET_W-1:0]                          lpn_offset_i,
    input  logic [    LMAX-1:0]                          lpn_pos_active_i,

    // probes for the cycle figures of fast nodes
    output logic                                         probe_issue_o,
    output logic                                         probe_leaf_o,
    output logic                                         probe_hold_o,
    output logic                                         probe_cap_valid_o,
    output logic                                         probe_cap_last_o,
    output logic [         2:0]                          probe_node_kind_o,
    output logic [NODE_SIZE_W-1:0]                       probe_node_size_log2_o,
    output logic                                         probe_node_busy_o,
    output logic                                         probe_node_psum_done_o,
    output logic                                         probe_surv_valid_o,
    output logic                                         probe_surv_node_o,
    output logic                                         probe_surv_node_end_o,
    output logic                                         probe_surv_all_frozen_o,
    output logic                                         probe_stage_valid_o,
    output logic                                         probe_stage_path_taken_o,
    output logic                                         probe_stage_crc_taken_o
);

  // ==========================================================================
  // Boundary packing
  // ==========================================================================

  bank_token_t                   bank;
  table_token_t                  table_token;
  l1_write_t                     l1_wr;
  result_beat_t                  res_beat;
  logic                          bank_valid;
  logic                          bank_ready;
  logic                          table_valid;
  logic                          table_ready;
  logic                          table_release;
  logic                          table_release_half;
  logic                          abort_valid;
  logic         [     TAG_W-1:0] abort_tag;
  logic                          pcms_start;
  logic                          pcms_start_bank;
  logic         [  N_LOG2_W-1:0] pcms_start_n_log2;
  logic                          pcms_done;
  logic                          l1_wr_valid;
  logic                          ftab_wr_valid;
  logic                          ftab_wr_half;
  logic         [           2:0] ftab_wr_addr;
  logic         [AXI_DATA_W-1:0] ftab_wr_data;
  logic                          res_valid;
  logic                          res_ready;

  always_comb begin
    bank                       = '0;
    bank.bank                  = bank_id_i;
    bank.cand.status           = CST_CRC_PASS;
    bank.cand.n_log2           = n_log2_i;
    bank.cand.k                = k_i;
    bank.cand.id               = id_i;
    bank.cand.tag              = tag_i;
    bank.cand.index            = index_i;
    bank.cand.job.l_log2       = l_log2_i;
    bank.cand.job.m_log2       = m_log2_i;
    bank.cand.job.q            = q_i;
    bank.cand.job.crc_len      = crc_len_i;
    bank.cand.job.crc_poly     = crc_poly_i;
    bank.cand.job.crc_init     = crc_init_i;
    bank.cand.job.et_threshold = et_threshold_i;
    bank.cand.job.fast         = fast_kinds_t'(fast_i);
    table_token                = '0;
    table_token.half           = table_half_i;
    table_token.loaded         = table_loaded_i;
    table_token.status         = CST_CRC_PASS;
    l1_wr.base                 = l1_wr_base_i;
    l1_wr.f                    = l1_wr_f_i;
    l1_wr.g0                   = l1_wr_g0_i;
    l1_wr.g1                   = l1_wr_g1_i;
  end

  assign bank_valid           = bank_valid_i;
  assign bank_ready_o         = bank_ready;
  assign table_valid          = table_valid_i;
  assign table_ready_o        = table_ready;
  assign table_release_o      = table_release;
  assign table_release_half_o = table_release_half;
  assign abort_valid          = abort_valid_i;
  assign abort_tag            = abort_tag_i;
  assign pcms_start_o         = pcms_start;
  assign pcms_start_bank_o    = pcms_start_bank;
  assign pcms_start_n_log2_o  = pcms_start_n_log2;
  assign pcms_done            = pcms_done_i;
  assign l1_wr_valid          = l1_wr_valid_i;
  assign ftab_wr_valid        = ftab_wr_valid_i;
  assign ftab_wr_half         = ftab_wr_half_i;
  assign ftab_wr_addr         = ftab_wr_addr_i;
  assign ftab_wr_data         = ftab_wr_data_i;
  assign res_valid_o          = res_valid;
  assign res_ready            = res_ready_i;
  assign res_data_o           = res_beat.data;
  assign res_record_o         = res_beat.record;
  assign res_last_o           = res_beat.last;

  // ==========================================================================
  // Decode core wiring, as in cfy_top
  // ==========================================================================

  // decode core control
  logic                                                    cand_start;
  core_cfg_t                                               core_cfg;
  logic                                                    path_ready;
  logic                                                    sym_req_valid;
  logic         [      SYM_W-1:0]                          sym_req_symbol;
  logic         [       MMAX-1:0]                          sym_frozen;
  logic                                                    sym_all_frozen;
  logic         [     LEVELS-1:0]                          sym_node_fast;
  node_class_e  [     LEVELS-1:0]                          sym_node_class;
  logic                                                    psum_req_valid;
  logic         [    LEVEL_W-1:0]                          psum_req_level;
  logic         [      POS_W-1:0]                          psum_req_base;
  logic         [      LANES-1:0]                          psum_lanes;
  logic                                                    psum_l1_req_valid;
  logic         [      POS_W-1:0]                          psum_l1_lo_base;
  logic         [      POS_W-1:0]                          psum_l1_hi_base;
  logic         [      LANES-1:0]                          psum_l1_lo;
  logic         [      LANES-1:0]                          psum_l1_hi;
  logic                                                    level_written;
  logic         [    LEVEL_W-1:0]                          level_written_level;
  logic         [       LMAX-1:0][ LEVELS-1:0][SLOT_W-1:0] rd_ptr;
  logic                                                    apply_valid;
  logic         [       LMAX-1:0][ SLOT_W-1:0]             apply_source;
  logic         [       LMAX-1:0][  HYP_W-1:0]             apply_hyp;
  logic         [       LMAX-1:0]                          apply_active;
  logic                                                    frozen_valid;
  logic         [      SYM_W-1:0]                          frozen_symbol;

  // seq, mpu and lmem
  logic                                                    op_valid;
  logic                                                    op_func;
  logic                                                    op_leaf;
  sym_info_t                                               op_info;
  logic                                                    op_group_en;
  logic         [            1:0]                          op_group;
  logic                                                    op_l1;
  logic                                                    op_l1_right;
  logic                                                    op_l1_hi16;
  logic         [            3:0]                          op_l1_lo_row;
  logic         [            3:0]                          op_l1_hi_row;
  logic         [    LEVEL_W-1:0]                          op_rd_level;
  logic         [            4:0]                          op_rd_lo_row;
  logic         [            4:0]                          op_rd_hi_row;
  logic                                                    op_fold;
  logic         [            2:0]                          op_fold_log2;
  logic                                                    op_wr;
  logic                                                    op_wr_bank;
  logic         [            4:0]                          op_wr_row;
  logic                                                    op_pre;
  logic                                                    ahead_valid;
  logic                                                    ahead_wr;
  logic                                                    ahead_wr_bank;
  logic         [            4:0]                          ahead_wr_row;
  logic                                                    ahead_leaf;
  sym_info_t                                               ahead_info;
  logic         [            2:0]                          ahead_size_log2;
  msg_t         [      LANES-1:0]                          pu_out;
  msg_t         [      LANES-1:0]                          opnd_a;
  msg_t         [      LANES-1:0]                          opnd_b;
  logic         [      LANES-1:0]                          opnd_beta;

  // costs, screening and pruning
  logic                                                    cost_valid;
  cost_t        [       LMAX-1:0][HYP_MAX-1:0]             cost;
  sym_info_t                                               cost_info;
  logic         [       LMAX-1:0][ SLOT_W-1:0]             slot_of_pos;
  logic                                                    surv_valid;
  survivor_t    [       LMAX-1:0]                          surv;
  sym_info_t                                               surv_info;
  pm_t          [       LMAX-1:0]                          pm;
  logic         [   OFFSET_W-1:0]                          offset;

  // candidate end, selection and early termination
  logic                                                    end_valid;
  end_kind_e                                               end_kind;
  cand_status_e                                            end_status;
  logic                                                    early_term;
  logic                                                    sel_valid;
  logic         [     SLOT_W-1:0]                          sel_position;
  logic                                                    sel_pass;

  // screening to pruning
  logic                                                    scr_valid;
  cost_t        [       LMAX-1:0][HYP_MAX-1:0]             scr_cost;
  logic         [       LMAX-1:0][HYP_MAX-1:0]             scr_hyp_valid;
  sym_info_t                                               scr_info;
  logic         [       LMAX-1:0]                          pos_active;


  // fast nodes
  logic                                                    op_pass;
  logic                                                    node_start;
  node_class_e                                             node_kind;
  logic         [    LEVEL_W-1:0]                          node_level;
  logic         [NODE_SIZE_W-1:0]                          node_size_log2;
  logic         [      POS_W-1:0]                          node_base;
  logic                                                    node_last;
  logic                                                    cap_valid;
  logic                                                    cap_last;
  logic         [      POS_W-1:0]                          cap_elem;
  logic         [ LANE_IDX_W-1:0]                          cap_lane_lo;
  logic         [LANE_LOG2_W-1:0]                          cap_width_log2;
  logic                                                    node_done;
  logic                                                    node_psum_done;
  logic                                                    node_busy;
  logic                                                    step_valid;
  sym_info_t                                               step_info;
  pm_t          [       LMAX-1:0]                          step_upd_cost;
  cost_t        [       LMAX-1:0][        1:0]             step_cost;
  logic                                                    stage_valid;
  node_stage_t                                             stage;
  logic                                                    stage_path_taken;
  logic                                                    stage_crc_taken;

  cfy_seq u_seq (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .bank_valid_i         (bank_valid),
      .bank_ready_o         (bank_ready),
      .bank_i               (bank),
      .table_valid_i        (table_valid),
      .table_ready_o        (table_ready),
      .table_i              (table_token),
      .table_release_o      (table_release),
      .table_release_half_o (table_release_half),
      .abort_valid_i        (abort_valid),
      .abort_tag_i          (abort_tag),
      .pcms_start_o         (pcms_start),
      .pcms_start_bank_o    (pcms_start_bank),
      .pcms_start_n_log2_o  (pcms_start_n_log2),
      .pcms_done_i          (pcms_done),
      .cand_start_o         (cand_start),
      .core_cfg_o           (core_cfg),
      .path_ready_i         (path_ready),
      .sym_req_valid_o      (sym_req_valid),
      .sym_req_symbol_o     (sym_req_symbol),
      .sym_frozen_i         (sym_frozen),
      .sym_all_frozen_i     (sym_all_frozen),
      .sym_node_fast_i      (sym_node_fast),
      .sym_node_class_i     (sym_node_class),
      .psum_req_valid_o     (psum_req_valid),
      .psum_req_level_o     (psum_req_level),
      .psum_req_base_o      (psum_req_base),
      .psum_l1_req_valid_o  (psum_l1_req_valid),
      .psum_l1_lo_base_o    (psum_l1_lo_base),
      .psum_l1_hi_base_o    (psum_l1_hi_base),
      .level_written_o      (level_written),
      .level_written_level_o(level_written_level),
      .frozen_valid_o       (frozen_valid),
      .frozen_symbol_o      (frozen_symbol),
      .surv_valid_i         (surv_valid),
      .surv_i               (surv),
      .surv_info_i          (surv_info),
      .early_term_i         (early_term),
      .end_valid_o          (end_valid),
      .end_kind_o           (end_kind),
      .end_status_o         (end_status),
      .op_valid_o           (op_valid),
      .op_func_o            (op_func),
      .op_leaf_o            (op_leaf),
      .op_info_o            (op_info),
      .op_group_en_o        (op_group_en),
      .op_group_o           (op_group),
      .op_l1_o              (op_l1),
      .op_l1_right_o        (op_l1_right),
      .op_l1_hi16_o         (op_l1_hi16),
      .op_l1_lo_row_o       (op_l1_lo_row),
      .op_l1_hi_row_o       (op_l1_hi_row),
      .op_rd_level_o        (op_rd_level),
      .op_rd_lo_row_o       (op_rd_lo_row),
      .op_rd_hi_row_o       (op_rd_hi_row),
      .op_fold_o            (op_fold),
      .op_fold_log2_o       (op_fold_log2),
      .op_wr_o              (op_wr),
      .op_wr_bank_o         (op_wr_bank),
      .op_wr_row_o          (op_wr_row),
      .op_pre_o             (op_pre),
      .sel_valid_o          (ahead_valid),
      .sel_wr_o             (ahead_wr),
      .sel_wr_bank_o        (ahead_wr_bank),
      .sel_wr_row_o         (ahead_wr_row),
      .sel_leaf_o           (ahead_leaf),
      .sel_info_o           (ahead_info),
      .sel_size_log2_o      (ahead_size_log2),
      .op_pass_o            (op_pass),
      .node_start_o         (node_start),
      .node_kind_o          (node_kind),
      .node_level_o         (node_level),
      .node_size_log2_o     (node_size_log2),
      .node_base_o          (node_base),
      .node_last_o          (node_last),
      .cap_valid_o          (cap_valid),
      .cap_last_o           (cap_last),
      .cap_elem_o           (cap_elem),
      .cap_lane_lo_o        (cap_lane_lo),
      .cap_width_log2_o     (cap_width_log2),
      .node_done_i          (node_done),
      .node_psum_done_i     (node_psum_done),
      .node_busy_i          (node_busy)
  );

  cfy_lmem u_lmem (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (core_cfg),
      .l1_wr_valid_i (l1_wr_valid),
      .l1_wr_i       (l1_wr),
      .rd_ptr_i      (rd_ptr),
      .psum_lanes_i  (psum_lanes),
      .psum_l1_lo_i  (psum_l1_lo),
      .psum_l1_hi_i  (psum_l1_hi),
      .op_valid_i    (op_valid),
      .op_l1_i       (op_l1),
      .op_l1_right_i (op_l1_right),
      .op_l1_hi16_i  (op_l1_hi16),
      .op_l1_lo_row_i(op_l1_lo_row),
      .op_l1_hi_row_i(op_l1_hi_row),
      .op_rd_level_i (op_rd_level),
      .op_rd_lo_row_i(op_rd_lo_row),
      .op_rd_hi_row_i(op_rd_hi_row),
      .op_fold_i     (op_fold),
      .op_fold_log2_i(op_fold_log2),
      .op_wr_i       (op_wr),
      .op_wr_bank_i  (op_wr_bank),
      .op_wr_row_i   (op_wr_row),
      .sel_valid_i   (ahead_valid),
      .sel_wr_i      (ahead_wr),
      .sel_wr_bank_i (ahead_wr_bank),
      .sel_wr_row_i  (ahead_wr_row),
      .pu_out_i      (pu_out),
      .opnd_a_o      (opnd_a),
      .opnd_b_o      (opnd_b),
      .opnd_beta_o   (opnd_beta)
  );

  cfy_mpu u_mpu (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (core_cfg),
      .op_valid_i     (op_valid),
      .op_func_i      (op_func),
      .op_pass_i      (op_pass),
      .op_leaf_i      (op_leaf),
      .op_info_i      (op_info),
      .op_group_en_i  (op_group_en),
      .op_group_i     (op_group),
      .op_pre_i       (op_pre),
      .sel_valid_i    (ahead_valid),
      .sel_leaf_i     (ahead_leaf),
      .sel_info_i     (ahead_info),
      .sel_size_log2_i(ahead_size_log2),
      .apply_valid_i  (apply_valid),
      .apply_source_i (apply_source),
      .apply_hyp_i    (apply_hyp),
      .apply_active_i (apply_active),
      .opnd_a_i       (opnd_a),
      .opnd_b_i       (opnd_b),
      .opnd_beta_i    (opnd_beta),
      .pu_out_o       (pu_out),
      .cost_valid_o   (cost_valid),
      .cost_o         (cost),
      .cost_info_o    (cost_info)
  );

  cfy_mask u_mask (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cand_start_i    (cand_start),
      .cfg_i           (core_cfg),
      .ftab_wr_valid_i (ftab_wr_valid),
      .ftab_wr_half_i  (ftab_wr_half),
      .ftab_wr_addr_i  (ftab_wr_addr),
      .ftab_wr_data_i  (ftab_wr_data),
      .sym_req_valid_i (sym_req_valid),
      .sym_req_symbol_i(sym_req_symbol),
      .sym_frozen_o    (sym_frozen),
      .sym_all_frozen_o(sym_all_frozen),
      .sym_node_fast_o (sym_node_fast),
      .sym_node_class_o(sym_node_class),
      .cost_valid_i    (cost_valid),
      .cost_i          (cost),
      .cost_info_i     (cost_info),
      .slot_of_pos_i   (slot_of_pos),
      .pos_active_i    (pos_active),
      .scr_valid_o     (scr_valid),
      .scr_cost_o      (scr_cost),
      .scr_hyp_valid_o (scr_hyp_valid),
      .scr_info_o      (scr_info)
  );

  // ==========================================================================
  // Fast nodes
  // ==========================================================================


  assign scr_valid_o       = scr_valid;
  assign scr_cost_o        = scr_cost;
  assign scr_hyp_valid_o   = scr_hyp_valid;
  assign scr_symbol_o      = scr_info.symbol;
  assign scr_frozen_o      = scr_info.frozen;
  assign scr_all_frozen_o  = scr_info.all_frozen;
  assign scr_last_o        = scr_info.last;
  assign step_valid_o      = step_valid;
  assign step_all_frozen_o = step_info.all_frozen;
  assign step_end_o        = step_info.node_end;
  assign step_last_o       = step_info.last;
  assign step_symbol_o     = step_info.symbol;
  assign step_upd_cost_o   = step_upd_cost;
  assign step_cost_o       = step_cost;
  assign node_start_o      = node_start;
  assign cand_start_o      = cand_start;
  assign node_done_o       = node_done;

  // Without fast nodes the step nets are tied off below
  cfy_lpn u_lpn (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cand_start_i   (cand_start),
      .cfg_i          (core_cfg),
      .scr_valid_i    (scr_valid),
      .scr_cost_i     (scr_cost),
      .scr_hyp_valid_i(scr_hyp_valid),
      .scr_info_i     (scr_info),
      .node_valid_i   (step_valid),
      .node_info_i    (step_info),
      .node_upd_cost_i(step_upd_cost),
      .node_cost_i    (step_cost),
      .pos_active_o   (pos_active),
      .surv_valid_o   (surv_valid),
      .surv_o         (surv),
      .surv_info_o    (surv_info),
      .pm_o           (pm),
      .offset_o       (offset)
  );

`ifdef CORE_INT_FAST
  // Symbols and node steps are pruned by cfy_lpn, and the bench checks the
  // costs that reach it against the reference model
  logic unused_replay;

  assign unused_replay = ^{lpn_surv_valid_i, lpn_surv_active_i, lpn_surv_source_i, lpn_surv_hyp_i,
                           lpn_surv_symbol_i, lpn_surv_frozen_i, lpn_surv_all_frozen_i,
                           lpn_surv_last_i, lpn_surv_node_i, lpn_surv_node_end_i, lpn_pm_i,
                           lpn_offset_i, lpn_pos_active_i};

  cfy_node u_node (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cand_start_i      (cand_start),
      .cfg_i             (core_cfg),
      .node_start_i      (node_start),
      .node_kind_i       (node_kind),
      .node_level_i      (node_level),
      .node_size_log2_i  (node_size_log2),
      .node_base_i       (node_base),
      .node_last_i       (node_last),
      .slot_of_pos_i     (slot_of_pos),
      .pos_active_i      (pos_active),
      .cap_valid_i       (cap_valid),
      .cap_last_i        (cap_last),
      .cap_elem_i        (cap_elem),
      .cap_lane_lo_i     (cap_lane_lo),
      .cap_width_log2_i  (cap_width_log2),
      .pu_out_i          (pu_out),
      .step_valid_o      (step_valid),
      .step_info_o       (step_info),
      .step_upd_cost_o   (step_upd_cost),
      .step_cost_o       (step_cost),
      .surv_valid_i      (surv_valid),
      .surv_i            (surv),
      .surv_info_i       (surv_info),
      .node_done_o       (node_done),
      .node_busy_o       (node_busy),
      .stage_valid_o     (stage_valid),
      .stage_o           (stage),
      .stage_path_taken_i(stage_path_taken),
      .stage_crc_taken_i (stage_crc_taken)
  );
`else
  assign node_done     = 1'b0;
  assign node_busy     = 1'b0;
  assign step_valid    = 1'b0;
  assign step_info     = '0;
  assign step_upd_cost = '0;
  assign step_cost     = '0;
  assign stage_valid   = 1'b0;
  assign stage         = '0;
`endif

  logic [cfy_pkg::OFFSET_W-1:0] early_term_offset;

  cfy_path u_path (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cand_start_i         (cand_start),
      .cfg_i                (core_cfg),
      .path_ready_o         (path_ready),
      .surv_valid_i         (surv_valid),
      .surv_i               (surv),
      .surv_info_i          (surv_info),
      .pm_i                 (pm),
      .offset_i             (offset),
      .early_term_offset_i  (early_term_offset),
      .frozen_valid_i       (frozen_valid),
      .frozen_symbol_i      (frozen_symbol),
      .level_written_i      (level_written),
      .level_written_level_i(level_written_level),
      .psum_req_valid_i     (psum_req_valid),
      .psum_req_level_i     (psum_req_level),
      .psum_req_base_i      (psum_req_base),
      .psum_lanes_o         (psum_lanes),
      .psum_l1_req_valid_i  (psum_l1_req_valid),
      .psum_l1_lo_base_i    (psum_l1_lo_base),
      .psum_l1_hi_base_i    (psum_l1_hi_base),
      .psum_l1_lo_o         (psum_l1_lo),
      .psum_l1_hi_o         (psum_l1_hi),
      .slot_of_pos_o        (slot_of_pos),
      .rd_ptr_o             (rd_ptr),
      .apply_valid_o        (apply_valid),
      .apply_source_o       (apply_source),
      .apply_hyp_o          (apply_hyp),
      .apply_active_o       (apply_active),
      .stage_valid_i        (stage_valid),
      .stage_i              (stage),
      .stage_path_taken_o   (stage_path_taken),
      .node_psum_done_o     (node_psum_done),
      .sel_valid_i          (sel_valid),
      .sel_position_i       (sel_position),
      .sel_pass_i           (sel_pass),
      .end_valid_i          (end_valid),
      .end_kind_i           (end_kind),
      .end_status_i         (end_status),
      .res_valid_o          (res_valid),
      .res_ready_i          (res_ready),
      .res_o                (res_beat)
  );

  cfy_crc u_crc (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cand_start_i       (cand_start),
      .cfg_i              (core_cfg),
      .surv_valid_i       (surv_valid),
      .surv_i             (surv),
      .surv_info_i        (surv_info),
      .pm_i               (pm),
      .offset_i           (offset),
      .stage_valid_i      (stage_valid),
      .stage_i            (stage),
      .stage_crc_taken_o  (stage_crc_taken),
      .early_term_o       (early_term),
      .early_term_offset_o(early_term_offset),
      .sel_valid_o        (sel_valid),
      .sel_position_o     (sel_position),
      .sel_pass_o         (sel_pass)
  );

  assign end_valid_o = end_valid;
  assign end_kind_o  = end_kind;
  assign cycles_o    = u_seq.cycles_q;

  // ==========================================================================
  // Probes
  // ==========================================================================

  assign probe_issue_o            = op_valid || ahead_valid;
  assign probe_leaf_o             = op_valid && op_leaf && !op_pre;
  assign probe_hold_o             = u_seq.u_sched.issue_slot && u_seq.u_sched.issue_hold;
  assign probe_cap_valid_o        = cap_valid;
  assign probe_cap_last_o         = cap_last;
  assign probe_node_kind_o        = 3'(node_kind);
  assign probe_node_size_log2_o   = node_size_log2;
  assign probe_node_busy_o        = node_busy;
  assign probe_node_psum_done_o   = node_psum_done;
  assign probe_surv_valid_o       = surv_valid;
  assign probe_surv_node_o        = surv_info.node;
  assign probe_surv_node_end_o    = surv_info.node_end;
  assign probe_surv_all_frozen_o  = surv_info.all_frozen;
  assign probe_stage_valid_o      = stage_valid;
  assign probe_stage_path_taken_o = stage_path_taken;
  assign probe_stage_crc_taken_o  = stage_crc_taken;

  // ==========================================================================
  // Op trace
  // ==========================================================================

  // With +optrace=FILE every cycle that issues or looks up anything is
  // written out, so that two builds can be compared cycle by cycle
  int unsigned trace_cycle;
  int          trace_fd;

  initial begin
    string trace_path;
    trace_cycle = 0;
    trace_fd    = 0;
    if ($value$plusargs("optrace=%s", trace_path)) trace_fd = $fopen(trace_path, "w");
  end

  always @(posedge clk_i) begin
    trace_cycle <= trace_cycle + 1;
    if (trace_fd != 0 && (u_seq.op_valid_o || u_seq.sel_valid_o || u_seq.sym_req_valid_o ||
                          u_seq.psum_req_valid_o || u_seq.psum_l1_req_valid_o ||
                          u_seq.frozen_valid_o || u_seq.level_written_o || u_seq.end_valid_o ||
                          u_seq.cand_start_o)) begin
      $fwrite(trace_fd,
              "%0d op %b %b %b %h %b %0d %b %b %b %0d %0d %0d %0d %0d %b %0d %b %b %0d %b",
              trace_cycle, u_seq.op_valid_o, u_seq.op_func_o, u_seq.op_leaf_o, u_seq.op_info_o,
              u_seq.op_group_en_o, u_seq.op_group_o, u_seq.op_l1_o, u_seq.op_l1_right_o,
              u_seq.op_l1_hi16_o, u_seq.op_l1_lo_row_o, u_seq.op_l1_hi_row_o, u_seq.op_rd_level_o,
              u_seq.op_rd_lo_row_o, u_seq.op_rd_hi_row_o, u_seq.op_fold_o, u_seq.op_fold_log2_o,
              u_seq.op_wr_o, u_seq.op_wr_bank_o, u_seq.op_wr_row_o, u_seq.op_pre_o);
      $fwrite(trace_fd, " sel %b %b %b %0d %b %h %0d", u_seq.sel_valid_o, u_seq.sel_wr_o,
              u_seq.sel_wr_bank_o, u_seq.sel_wr_row_o, u_seq.sel_leaf_o, u_seq.sel_info_o,
              u_seq.sel_size_log2_o);
      $fwrite(trace_fd, " sym %b %0d psum %b %0d %0d l1 %b %0d %0d", u_seq.sym_req_valid_o,
              u_seq.sym_req_symbol_o, u_seq.psum_req_valid_o, u_seq.psum_req_level_o,
              u_seq.psum_req_base_o, u_seq.psum_l1_req_valid_o, u_seq.psum_l1_lo_base_o,
              u_seq.psum_l1_hi_base_o);
      $fwrite(trace_fd, " fz %b %0d lw %b %0d end %b %0d start %b\n", u_seq.frozen_valid_o,
              u_seq.frozen_symbol_o, u_seq.level_written_o, u_seq.level_written_level_o,
              u_seq.end_valid_o, u_seq.end_kind_o, u_seq.cand_start_o);
    end
  end

endmodule
