// ============================================================================
// tb_node_top.sv : flat-port harness of cfy_node for the unit testbench
// ============================================================================

module tb_node_top
  import cfy_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     cand_start_i,
    input  logic [     L_LOG2_W-1:0] l_log2_i,
    input  logic [     M_LOG2_W-1:0] m_log2_i,
    // node start
    input  logic                     node_start_i,
    input  logic [              2:0] node_kind_i,
    input  logic [      LEVEL_W-1:0] node_level_i,
    input  logic [  NODE_SIZE_W-1:0] node_size_log2_i,
    input  logic [        POS_W-1:0] node_base_i,
    input  logic                     node_last_i,
    input  logic [  LMAX*SLOT_W-1:0] slot_of_pos_i,
    input  logic [         LMAX-1:0] pos_active_i,
    // capture
    input  logic                     cap_valid_i,
    input  logic                     cap_last_i,
    input  logic [        POS_W-1:0] cap_elem_i,
    input  logic [   LANE_IDX_W-1:0] cap_lane_lo_i,
    input  logic [  LANE_LOG2_W-1:0] cap_width_log2_i,
    input  logic [  LANES*MSG_W-1:0] pu_out_i,
    // steps
    output logic                     step_valid_o,
    output logic                     step_node_o,
    output logic                     step_node_end_o,
    output logic [        SYM_W-1:0] step_symbol_o,
    output logic [         MMAX-1:0] step_frozen_o,
    output logic                     step_all_frozen_o,
    output logic                     step_last_o,
    output logic [    LMAX*PM_W-1:0] step_upd_cost_o,
    output logic [LMAX*2*COST_W-1:0] step_cost_o,
    // survivors
    input  logic                     surv_valid_i,
    input  logic [         LMAX-1:0] surv_active_i,
    input  logic [  LMAX*SLOT_W-1:0] surv_source_i,
    input  logic [   LMAX*HYP_W-1:0] surv_hyp_i,
    input  logic                     surv_node_i,
    input  logic                     surv_node_end_i,
    input  logic [        SYM_W-1:0] surv_symbol_i,
    input  logic [         MMAX-1:0] surv_frozen_i,
    input  logic                     surv_all_frozen_i,
    input  logic                     surv_last_i,
    // staging
    output logic                     node_done_o,
    output logic                     node_busy_o,
    output logic                     stage_valid_o,
    output logic [              2:0] stage_kind_o,
    output logic [      LEVEL_W-1:0] stage_level_o,
    output logic [  NODE_SIZE_W-1:0] stage_size_log2_o,
    output logic [        POS_W-1:0] stage_base_o,
    output logic                     stage_last_o,
    output logic [         LMAX-1:0] stage_active_o,
    output logic [  LMAX*SLOT_W-1:0] stage_origin_o,
    output logic [   LMAX*LANES-1:0] stage_u_o,
    output logic [   LMAX*LANES-1:0] stage_x_o,
    input  logic                     stage_path_taken_i,
    input  logic                     stage_crc_taken_i
);

  core_cfg_t                    cfg;
  sym_info_t                    step_info;
  sym_info_t                    surv_info;
  survivor_t   [ LMAX-1:0]      surv;
  pm_t         [ LMAX-1:0]      step_upd_cost;
  cost_t       [ LMAX-1:0][1:0] step_cost;
  msg_t        [LANES-1:0]      pu_out;
  node_stage_t                  stage;

  always_comb begin
    cfg        = '0;
    cfg.l_log2 = l_log2_i;
    cfg.m_log2 = m_log2_i;
  end

  assign pu_out = pu_out_i;

  always_comb begin
    for (int p = 0; p < LMAX; p++) begin
      surv[p].active = surv_active_i[p];
      surv[p].source = surv_source_i[p*SLOT_W+:SLOT_W];
      surv[p].hyp    = surv_hyp_i[p*HYP_W+:HYP_W];
    end
  end

  assign surv_info.node       = surv_node_i;
  assign surv_info.node_end   = surv_node_end_i;
  assign surv_info.symbol     = surv_symbol_i;
  assign surv_info.frozen     = surv_frozen_i;
  assign surv_info.all_frozen = surv_all_frozen_i;
  assign surv_info.last       = surv_last_i;

  cfy_node u_node (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cand_start_i      (cand_start_i),
      .cfg_i             (cfg),
      .node_start_i      (node_start_i),
      .node_kind_i       (node_class_e'(node_kind_i)),
      .node_level_i      (node_level_i),
      .node_size_log2_i  (node_size_log2_i),
      .node_base_i       (node_base_i),
      .node_last_i       (node_last_i),
      .slot_of_pos_i     (slot_of_pos_i),
      .pos_active_i      (pos_active_i),
      .cap_valid_i       (cap_valid_i),
      .cap_last_i        (cap_last_i),
      .cap_elem_i        (cap_elem_i),
      .cap_lane_lo_i     (cap_lane_lo_i),
      .cap_width_log2_i  (cap_width_log2_i),
      .pu_out_i          (pu_out),
      .step_valid_o      (step_valid_o),
      .step_info_o       (step_info),
      .step_upd_cost_o   (step_upd_cost),
      .step_cost_o       (step_cost),
      .surv_valid_i      (surv_valid_i),
      .surv_i            (surv),
      .surv_info_i       (surv_info),
      .node_done_o       (node_done_o),
      .node_busy_o       (node_busy_o),
      .stage_valid_o     (stage_valid_o),
      .stage_o           (stage),
      .stage_path_taken_i(stage_path_taken_i),
      .stage_crc_taken_i (stage_crc_taken_i)
  );

  assign step_node_o       = step_info.node;
  assign step_node_end_o   = step_info.node_end;
  assign step_symbol_o     = step_info.symbol;
  assign step_frozen_o     = step_info.frozen;
  assign step_all_frozen_o = step_info.all_frozen;
  assign step_last_o       = step_info.last;
  assign step_upd_cost_o   = step_upd_cost;
  assign step_cost_o       = step_cost;

  assign stage_kind_o      = stage.kind;
  assign stage_level_o     = stage.level;
  assign stage_size_log2_o = stage.size_log2;
  assign stage_base_o      = stage.base;
  assign stage_last_o      = stage.last;
  assign stage_active_o    = stage.active;
  assign stage_origin_o    = stage.origin;
  assign stage_u_o         = stage.u;
  assign stage_x_o         = stage.x;

endmodule
