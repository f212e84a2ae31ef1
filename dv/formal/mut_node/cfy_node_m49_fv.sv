// ============================================================================
// cfy_node_m49_fv.sv : miter of cfy_node against mutant m49
// ============================================================================

module cfy_node_m49_fv
  import cfy_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      cand_start_i,
    input core_cfg_t                                 cfg_i,
    input logic                                      node_start_i,
    input node_class_e                               node_kind_i,
    input logic        [    LEVEL_W-1:0]             node_level_i,
    input logic        [NODE_SIZE_W-1:0]             node_size_log2_i,
    input logic        [      POS_W-1:0]             node_base_i,
    input logic                                      node_last_i,
    input logic        [       LMAX-1:0][SLOT_W-1:0] slot_of_pos_i,
    input logic        [       LMAX-1:0]             pos_active_i,
    input logic                                      cap_valid_i,
    input logic                                      cap_last_i,
    input logic        [      POS_W-1:0]             cap_elem_i,
    input logic        [ LANE_IDX_W-1:0]             cap_lane_lo_i,
    input logic        [LANE_LOG2_W-1:0]             cap_width_log2_i,
    input msg_t        [      LANES-1:0]             pu_out_i,
    input logic                                      surv_valid_i,
    input survivor_t   [       LMAX-1:0]             surv_i,
    input sym_info_t                                 surv_info_i,
    input logic                                      stage_path_taken_i,
    input logic                                      stage_crc_taken_i
);

  // Harness state starts from its initial values, the design from reset
  logic first_q = 1'b1;
  logic gap_q = 1'b0;
  logic rst_ni;

  assign rst_ni = !first_q;

  // ==========================================================================
  // Original and mutant on the same inputs
  // ==========================================================================

  logic                        step_valid   [2];
  sym_info_t                   step_info    [2];
  pm_t         [LMAX-1:0]      step_upd_cost[2];
  cost_t       [LMAX-1:0][1:0] step_cost    [2];
  logic                        node_done    [2];
  logic                        node_busy    [2];
  logic                        stage_valid  [2];
  node_stage_t                 stage        [2];

  cfy_node u_orig (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cand_start_i      (cand_start_i),
      .cfg_i             (cfg_i),
      .node_start_i      (node_start_i),
      .node_kind_i       (node_kind_i),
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
      .pu_out_i          (pu_out_i),
      .step_valid_o      (step_valid[0]),
      .step_info_o       (step_info[0]),
      .step_upd_cost_o   (step_upd_cost[0]),
      .step_cost_o       (step_cost[0]),
      .surv_valid_i      (surv_valid_i),
      .surv_i            (surv_i),
      .surv_info_i       (surv_info_i),
      .node_done_o       (node_done[0]),
      .node_busy_o       (node_busy[0]),
      .stage_valid_o     (stage_valid[0]),
      .stage_o           (stage[0]),
      .stage_path_taken_i(stage_path_taken_i),
      .stage_crc_taken_i (stage_crc_taken_i)
  );

  cfy_node_mutant u_mut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cand_start_i      (cand_start_i),
      .cfg_i             (cfg_i),
      .node_start_i      (node_start_i),
      .node_kind_i       (node_kind_i),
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
      .pu_out_i          (pu_out_i),
      .step_valid_o      (step_valid[1]),
      .step_info_o       (step_info[1]),
      .step_upd_cost_o   (step_upd_cost[1]),
      .step_cost_o       (step_cost[1]),
      .surv_valid_i      (surv_valid_i),
      .surv_i            (surv_i),
      .surv_info_i       (surv_info_i),
      .node_done_o       (node_done[1]),
      .node_busy_o       (node_busy[1]),
      .stage_valid_o     (stage_valid[1]),
      .stage_o           (stage[1]),
      .stage_path_taken_i(stage_path_taken_i),
      .stage_crc_taken_i (stage_crc_taken_i)
  );

  // ==========================================================================
  // Neighbour protocol
  // ==========================================================================

  // Reset in the first cycle only. gap_q is set from a candidate start to
  // the next node start, and no capture comes in that gap, because the
  // scheduler sends a node's chunks with or after its start.
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    if (!rst_ni) begin
      gap_q <= 1'b0;
    end else if (cand_start_i) begin
      gap_q <= 1'b1;
    end else if (node_start_i) begin
      gap_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!(cap_valid_i && !node_start_i && gap_q));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The mutated register differs only in the gap, where the original holds
  // zero, and its one reader, the first-chunk flag, agrees in both copies
  always_comb begin
    if (rst_ni) begin
      assert (gap_q ? !u_orig.first_pending_q : u_orig.first_pending_q == u_mut.first_pending_q);
      assert (u_orig.cap_first == u_mut.cap_first);
    end
  end

`ifdef CFY_MITER_OUTPUTS
  // Every register that the mutated one reaches agrees in both copies. A
  // proven step of these lets the solver reach the outputs through the
  // duplicated sums and decisions. The list is the output cone of
  // first_pending_q in the flattened design.
  always_comb begin
    if (rst_ni) begin
      assert (u_orig.lane_first_q == u_mut.lane_first_q);
      assert (u_orig.u_sum.group_first_q == u_mut.u_sum.group_first_q);
      assert (u_orig.u_sum.sum0_q == u_mut.u_sum.sum0_q);
      assert (u_orig.u_sum.sum1_q == u_mut.u_sum.sum1_q);
      assert (u_orig.u_sum.parity_q == u_mut.u_sum.parity_q);
      assert (u_orig.moved_q == u_mut.moved_q);
      assert (u_orig.step_cost_q == u_mut.step_cost_q);
      assert (u_orig.step_upd_q == u_mut.step_upd_q);
      assert (u_orig.table_q == u_mut.table_q);
      assert (u_orig.x_q == u_mut.x_q);
      assert (u_orig.u_stage.stage_q == u_mut.u_stage.stage_q);
    end
  end

  // Every output agrees in every cycle after reset. A step and the staging
  // register are defined only with their valid, as on the ports of cfy_lpn
  // and cfy_path.
  always_comb begin
    if (rst_ni) begin
      assert (step_valid[0] == step_valid[1]);
      assert (node_done[0] == node_done[1]);
      assert (node_busy[0] == node_busy[1]);
      assert (stage_valid[0] == stage_valid[1]);
      if (step_valid[0]) begin
        assert (step_info[0] == step_info[1]);
        assert (step_upd_cost[0] == step_upd_cost[1]);
        assert (step_cost[0] == step_cost[1]);
      end
      if (stage_valid[0]) begin
        assert (stage[0] == stage[1]);
      end
    end
  end
`endif

endmodule
