// ============================================================================
// core_smoke_top.sv : sequencer, processing units and memories under test
// ============================================================================

`include "cfy_assert.svh"

module core_smoke_top
  import cfy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // candidate tokens
    input  logic                bank_valid_i,
    output logic                bank_ready_o,
    input  logic                bank_id_i,
    input  logic [         3:0] bank_status_i,
    input  logic                table_valid_i,
    output logic                table_ready_o,
    input  logic                table_half_i,
    input  logic                table_loaded_i,
    input  logic [         3:0] table_status_i,
    input  logic [N_LOG2_W-1:0] n_log2_i,
    input  logic [L_LOG2_W-1:0] l_log2_i,
    input  logic [M_LOG2_W-1:0] m_log2_i,
    input  logic [   TAG_W-1:0] tag_i,
    input  logic [OFFSET_W-1:0] et_threshold_i,
    output logic                table_release_o,
    output logic                table_release_half_o,
    input  logic                abort_valid_i,
    input  logic [   TAG_W-1:0] abort_tag_i,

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

    // path, mask and pruning stand-ins
    output logic                                         cand_start_o,
    output logic [N_LOG2_W-1:0]                          cfg_n_log2_o,
    output logic [L_LOG2_W-1:0]                          cfg_l_log2_o,
    output logic [M_LOG2_W-1:0]                          cfg_m_log2_o,
    output logic [   TAG_W-1:0]                          cfg_tag_o,
    input  logic                                         path_ready_i,
    output logic                                         sym_req_valid_o,
    output logic [   SYM_W-1:0]                          sym_req_symbol_o,
    input  logic [    MMAX-1:0]                          sym_frozen_i,
    input  logic                                         sym_all_frozen_i,
    input  logic [  LEVELS-1:0]                          sym_node_fast_i,
    input  logic [  LEVELS-1:0][        2:0]             sym_node_class_i,
    output logic                                         psum_req_valid_o,
    output logic [ LEVEL_W-1:0]                          psum_req_level_o,
    output logic [   POS_W-1:0]                          psum_req_base_o,
    input  logic [   LANES-1:0]                          psum_lanes_i,
    output logic                                         psum_l1_req_valid_o,
    output logic [   POS_W-1:0]                          psum_l1_lo_base_o,
    output logic [   POS_W-1:0]                          psum_l1_hi_base_o,
    input  logic [   LANES-1:0]                          psum_l1_lo_i,
    input  logic [   LANES-1:0]                          psum_l1_hi_i,
    output logic                                         level_written_o,
    output logic [ LEVEL_W-1:0]                          level_written_level_o,
    input  logic [    LMAX-1:0][ LEVELS-1:0][SLOT_W-1:0] rd_ptr_i,
    input  logic [    LMAX-1:0][ SLOT_W-1:0]             slot_of_pos_i,
    input  logic                                         apply_valid_i,
    input  logic [    LMAX-1:0][ SLOT_W-1:0]             apply_source_i,
    input  logic [    LMAX-1:0][  HYP_W-1:0]             apply_hyp_i,
    input  logic [    LMAX-1:0]                          apply_active_i,
    output logic                                         op_pre_o,
    output logic                                         ahead_valid_o,
    output logic                                         frozen_valid_o,
    output logic [   SYM_W-1:0]                          frozen_symbol_o,
    output logic                                         cost_valid_o,
    output logic [    LMAX-1:0][HYP_MAX-1:0][COST_W-1:0] cost_o,
    output logic [   SYM_W-1:0]                          cost_symbol_o,
    output logic [    MMAX-1:0]                          cost_frozen_o,
    output logic                                         cost_all_frozen_o,
    output logic                                         cost_last_o,
    input  logic                                         surv_valid_i,
    input  logic [    LMAX-1:0]                          surv_active_i,
    input  logic [    LMAX-1:0][ SLOT_W-1:0]             surv_source_i,
    input  logic [    LMAX-1:0][  HYP_W-1:0]             surv_hyp_i,
    input  logic [   SYM_W-1:0]                          surv_symbol_i,
    input  logic                                         surv_all_frozen_i,
    input  logic                                         surv_last_i,
    input  logic                                         surv_node_i,
    input  logic                                         surv_node_end_i,
    input  logic                                         early_term_i,
    output logic                                         end_valid_o,
    output logic [         1:0]                          end_kind_o,
    output logic [         3:0]                          end_status_o,
    output logic [        23:0]                          cycles_o,

    // fast-node stand-in
    output logic                              op_pass_o,
    output logic                              node_start_o,
    output logic [            2:0]            node_kind_o,
    output logic [    LEVEL_W-1:0]            node_level_o,
    output logic [NODE_SIZE_W-1:0]            node_size_log2_o,
    output logic [      POS_W-1:0]            node_base_o,
    output logic                              node_last_o,
    output logic                              cap_valid_o,
    output logic                              cap_last_o,
    output logic [      POS_W-1:0]            cap_elem_o,
    output logic [ LANE_IDX_W-1:0]            cap_lane_lo_o,
    output logic [LANE_LOG2_W-1:0]            cap_width_log2_o,
    output logic [      LANES-1:0][MSG_W-1:0] pu_out_o,
    input  logic                              node_done_i,
    input  logic                              node_psum_done_i,
    input  logic                              node_busy_i,

    // cfy_node, when built with it
    input  logic [ LMAX-1:0]                         pos_active_i,
    output logic                                     node_done_o,
    output logic                                     node_busy_o,
    output logic                                     step_valid_o,
    output logic                                     step_all_frozen_o,
    output logic                                     step_end_o,
    output logic                                     step_last_o,
    output logic [SYM_W-1:0]                         step_symbol_o,
    output logic [ LMAX-1:0][  PM_W-1:0]             step_upd_cost_o,
    output logic [ LMAX-1:0][       1:0][COST_W-1:0] step_cost_o,
    output logic                                     stage_valid_o,
    output logic [ LMAX-1:0]                         stage_active_o,
    output logic [ LMAX-1:0][SLOT_W-1:0]             stage_origin_o,
    output logic [ LMAX-1:0][ LANES-1:0]             stage_x_o,
    output logic [ LMAX-1:0][ LANES-1:0]             stage_u_o,
    input  logic                                     stage_path_taken_i,
    input  logic                                     stage_crc_taken_i
);

  // ==========================================================================
  // Token and survivor packing
  // ==========================================================================

  bank_token_t                            bank;
  table_token_t                           table_token;
  l1_write_t                              l1_wr;
  survivor_t    [  LMAX-1:0]              surv;
  sym_info_t                              surv_info;
  core_cfg_t                              core_cfg;
  cost_t        [  LMAX-1:0][HYP_MAX-1:0] cost;
  sym_info_t                              cost_info;
  node_class_e  [LEVELS-1:0]              sym_node_class;
  node_class_e                            node_kind;
  logic                                   op_pass;
  end_kind_e                              end_kind;
  cand_status_e                           end_status;

  always_comb begin
    bank                       = '0;
    bank.bank                  = bank_id_i;
    bank.cand.status           = cand_status_e'(bank_status_i);
    bank.cand.n_log2           = n_log2_i;
    bank.cand.job.l_log2       = l_log2_i;
    bank.cand.job.m_log2       = m_log2_i;
    bank.cand.job.et_threshold = et_threshold_i;
    bank.cand.tag              = tag_i;
    table_token                = '0;
    table_token.half           = table_half_i;
    table_token.loaded         = table_loaded_i;
    table_token.status         = cand_status_e'(table_status_i);
    l1_wr.base                 = l1_wr_base_i;
    l1_wr.f                    = l1_wr_f_i;
    l1_wr.g0                   = l1_wr_g0_i;
    l1_wr.g1                   = l1_wr_g1_i;
    for (int p = 0; p < LMAX; p++) begin
      surv[p].active = surv_active_i[p];
      surv[p].source = surv_source_i[p];
      surv[p].hyp    = surv_hyp_i[p];
    end
    surv_info            = '0;
    surv_info.symbol     = surv_symbol_i;
    surv_info.all_frozen = surv_all_frozen_i;
    surv_info.last       = surv_last_i;
    surv_info.node       = surv_node_i;
    surv_info.node_end   = surv_node_end_i;
    for (int l = 0; l < LEVELS; l++) begin
      sym_node_class[l] = node_class_e'(sym_node_class_i[l]);
    end
  end

  assign cfg_n_log2_o      = core_cfg.n_log2;
  assign cfg_l_log2_o      = core_cfg.l_log2;
  assign cfg_m_log2_o      = core_cfg.m_log2;
  assign cfg_tag_o         = core_cfg.tag;
  assign cost_o            = cost;
  assign cost_symbol_o     = cost_info.symbol;
  assign cost_frozen_o     = cost_info.frozen;
  assign cost_all_frozen_o = cost_info.all_frozen;
  assign cost_last_o       = cost_info.last;
  assign end_kind_o        = end_kind;
  assign end_status_o      = end_status;
  assign cycles_o          = u_seq.cycles_q;
  assign op_pass_o         = op_valid && op_pass;
  assign node_kind_o       = 3'(node_kind);
  assign pu_out_o          = pu_out;

  // ==========================================================================
  // Fast-node datapath
  // ==========================================================================

  logic        node_done;
  logic        node_busy;
  sym_info_t   step_info;
  node_stage_t stage;

`ifdef CORE_SMOKE_NODE
  cfy_node u_node (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cand_start_i      (cand_start_o),
      .cfg_i             (core_cfg),
      .node_start_i      (node_start_o),
      .node_kind_i       (node_kind),
      .node_level_i      (node_level_o),
      .node_size_log2_i  (node_size_log2_o),
      .node_base_i       (node_base_o),
      .node_last_i       (node_last_o),
      .slot_of_pos_i     (slot_of_pos_i),
      .pos_active_i      (pos_active_i),
      .cap_valid_i       (cap_valid_o),
      .cap_last_i        (cap_last_o),
      .cap_elem_i        (cap_elem_o),
      .cap_lane_lo_i     (cap_lane_lo_o),
      .cap_width_log2_i  (cap_width_log2_o),
      .pu_out_i          (pu_out),
      .step_valid_o      (step_valid_o),
      .step_info_o       (step_info),
      .step_upd_cost_o   (step_upd_cost_o),
      .step_cost_o       (step_cost_o),
      .surv_valid_i      (surv_valid_i),
      .surv_i            (surv),
      .surv_info_i       (surv_info),
      .node_done_o       (node_done),
      .node_busy_o       (node_busy),
      .stage_valid_o     (stage_valid_o),
      .stage_o           (stage),
      .stage_path_taken_i(stage_path_taken_i),
      .stage_crc_taken_i (stage_crc_taken_i)
  );
`else
  // The bench plays the node datapath itself
  assign node_done       = node_done_i;
  assign node_busy       = node_busy_i;
  assign step_valid_o    = 1'b0;
  assign step_info       = '0;
  assign step_upd_cost_o = '0;
  assign step_cost_o     = '0;
  assign stage_valid_o   = 1'b0;
  assign stage           = '0;
`endif

  assign node_done_o       = node_done;
  assign node_busy_o       = node_busy;
  assign step_all_frozen_o = step_info.all_frozen;
  assign step_end_o        = step_info.node_end;
  assign step_last_o       = step_info.last;
  assign step_symbol_o     = step_info.symbol;
  assign stage_active_o    = stage.active;
  assign stage_origin_o    = stage.origin;
  assign stage_x_o         = stage.x;
  assign stage_u_o         = stage.u;

  // ==========================================================================
  // Units under test
  // ==========================================================================

  logic                    op_valid;
  logic                    op_func;
  logic                    op_leaf;
  sym_info_t               op_info;
  logic                    op_group_en;
  logic      [        1:0] op_group;
  logic                    op_l1;
  logic                    op_l1_right;
  logic                    op_l1_hi16;
  logic      [        3:0] op_l1_lo_row;
  logic      [        3:0] op_l1_hi_row;
  logic      [LEVEL_W-1:0] op_rd_level;
  logic      [        4:0] op_rd_lo_row;
  logic      [        4:0] op_rd_hi_row;
  logic                    op_fold;
  logic      [        2:0] op_fold_log2;
  logic                    op_wr;
  logic                    op_wr_bank;
  logic      [        4:0] op_wr_row;
  logic                    op_pre;
  logic                    ahead_valid;
  logic                    ahead_wr;
  logic                    ahead_wr_bank;
  logic      [        4:0] ahead_wr_row;
  logic                    ahead_leaf;
  sym_info_t               ahead_info;
  logic      [        2:0] ahead_size_log2;

  assign op_pre_o      = op_valid && op_pre;
  assign ahead_valid_o = ahead_valid;
  msg_t [LANES-1:0] pu_out;
  msg_t [LANES-1:0] opnd_a;
  msg_t [LANES-1:0] opnd_b;
  logic [LANES-1:0] opnd_beta;

  cfy_seq u_seq (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .bank_valid_i         (bank_valid_i),
      .bank_ready_o         (bank_ready_o),
      .bank_i               (bank),
      .table_valid_i        (table_valid_i),
      .table_ready_o        (table_ready_o),
      .table_i              (table_token),
      .table_release_o      (table_release_o),
      .table_release_half_o (table_release_half_o),
      .abort_valid_i        (abort_valid_i),
      .abort_tag_i          (abort_tag_i),
      .pcms_start_o         (pcms_start_o),
      .pcms_start_bank_o    (pcms_start_bank_o),
      .pcms_start_n_log2_o  (pcms_start_n_log2_o),
      .pcms_done_i          (pcms_done_i),
      .cand_start_o         (cand_start_o),
      .core_cfg_o           (core_cfg),
      .path_ready_i         (path_ready_i),
      .sym_req_valid_o      (sym_req_valid_o),
      .sym_req_symbol_o     (sym_req_symbol_o),
      .sym_frozen_i         (sym_frozen_i),
      .sym_all_frozen_i     (sym_all_frozen_i),
      .sym_node_fast_i      (sym_node_fast_i),
      .sym_node_class_i     (sym_node_class),
      .psum_req_valid_o     (psum_req_valid_o),
      .psum_req_level_o     (psum_req_level_o),
      .psum_req_base_o      (psum_req_base_o),
      .psum_l1_req_valid_o  (psum_l1_req_valid_o),
      .psum_l1_lo_base_o    (psum_l1_lo_base_o),
      .psum_l1_hi_base_o    (psum_l1_hi_base_o),
      .level_written_o      (level_written_o),
      .level_written_level_o(level_written_level_o),
      .frozen_valid_o       (frozen_valid_o),
      .frozen_symbol_o      (frozen_symbol_o),
      .surv_valid_i         (surv_valid_i),
      .surv_i               (surv),
      .surv_info_i          (surv_info),
      .early_term_i         (early_term_i),
      .end_valid_o          (end_valid_o),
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
      .node_start_o         (node_start_o),
      .node_kind_o          (node_kind),
      .node_level_o         (node_level_o),
      .node_size_log2_o     (node_size_log2_o),
      .node_base_o          (node_base_o),
      .node_last_o          (node_last_o),
      .cap_valid_o          (cap_valid_o),
      .cap_last_o           (cap_last_o),
      .cap_elem_o           (cap_elem_o),
      .cap_lane_lo_o        (cap_lane_lo_o),
      .cap_width_log2_o     (cap_width_log2_o),
      .node_done_i          (node_done),
      .node_psum_done_i     (node_psum_done_i),
      .node_busy_i          (node_busy)
  );

  cfy_lmem u_lmem (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (core_cfg),
      .l1_wr_valid_i (l1_wr_valid_i),
      .l1_wr_i       (l1_wr),
      .rd_ptr_i      (rd_ptr_i),
      .psum_lanes_i  (psum_lanes_i),
      .psum_l1_lo_i  (psum_l1_lo_i),
      .psum_l1_hi_i  (psum_l1_hi_i),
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
      .apply_valid_i  (apply_valid_i),
      .apply_source_i (apply_source_i),
      .apply_hyp_i    (apply_hyp_i),
      .apply_active_i (apply_active_i),
      .opnd_a_i       (opnd_a),
      .opnd_b_i       (opnd_b),
      .opnd_beta_i    (opnd_beta),
      .pu_out_o       (pu_out),
      .cost_valid_o   (cost_valid_o),
      .cost_o         (cost),
      .cost_info_o    (cost_info)
  );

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
