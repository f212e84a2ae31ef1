// ============================================================================
// cfy_path_m59_fv.sv : miter of cfy_path against mutant m59
// ============================================================================

module cfy_path_m59_fv
  import cfy_pkg::*;
(
    input logic clk_i,
    input logic cand_start_i,
    input core_cfg_t cfg_i,
    input logic surv_valid_i,
    input survivor_t [LMAX-1:0] surv_i,
    input sym_info_t surv_info_i,
    input pm_t [LMAX-1:0] pm_i,
    input logic [OFFSET_W-1:0] offset_i,
    input logic [OFFSET_W-1:0] early_term_offset_i,
    input logic frozen_valid_i,
    input logic [SYM_W-1:0] frozen_symbol_i,
    input logic level_written_i,
    input logic [LEVEL_W-1:0] level_written_level_i,
    input logic psum_req_valid_i,
    input logic [LEVEL_W-1:0] psum_req_level_i,
    input logic [POS_W-1:0] psum_req_base_i,
    input logic psum_l1_req_valid_i,
    input logic [POS_W-1:0] psum_l1_lo_base_i,
    input logic [POS_W-1:0] psum_l1_hi_base_i,
    input logic stage_valid_i,
    input node_stage_t stage_i,
    input logic sel_valid_i,
    input logic [SLOT_W-1:0] sel_position_i,
    input logic sel_pass_i,
    input logic end_valid_i,
    input end_kind_e end_kind_i,
    input cand_status_e end_status_i,
    input logic res_ready_i
);

  // Harness state starts from its initial values, the design from reset
  logic first_q = 1'b1;
  logic warm_q = 1'b0;
  logic rst_ni;

  assign rst_ni = !first_q;

  // ==========================================================================
  // Original and mutant on the same inputs
  // ==========================================================================

  logic path_ready[2];
  logic [LANES-1:0] psum_lanes[2];
  logic [LANES-1:0] psum_l1_lo[2];
  logic [LANES-1:0] psum_l1_hi[2];
  logic [LMAX-1:0][SLOT_W-1:0] slot_of_pos[2];
  logic [LMAX-1:0][LEVELS-1:0][SLOT_W-1:0] rd_ptr[2];
  logic apply_valid[2];
  logic [LMAX-1:0][SLOT_W-1:0] apply_source[2];
  logic [LMAX-1:0][HYP_W-1:0] apply_hyp[2];
  logic [LMAX-1:0] apply_active[2];
  logic stage_path_taken[2];
  logic node_psum_done[2];
  logic res_valid[2];
  result_beat_t res[2];

  cfy_path u_orig (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cand_start_i         (cand_start_i),
      .cfg_i                (cfg_i),
      .path_ready_o         (path_ready[0]),
      .surv_valid_i         (surv_valid_i),
      .surv_i               (surv_i),
      .surv_info_i          (surv_info_i),
      .pm_i                 (pm_i),
      .offset_i             (offset_i),
      .early_term_offset_i  (early_term_offset_i),
      .frozen_valid_i       (frozen_valid_i),
      .frozen_symbol_i      (frozen_symbol_i),
      .level_written_i      (level_written_i),
      .level_written_level_i(level_written_level_i),
      .psum_req_valid_i     (psum_req_valid_i),
      .psum_req_level_i     (psum_req_level_i),
      .psum_req_base_i      (psum_req_base_i),
      .psum_lanes_o         (psum_lanes[0]),
      .psum_l1_req_valid_i  (psum_l1_req_valid_i),
      .psum_l1_lo_base_i    (psum_l1_lo_base_i),
      .psum_l1_hi_base_i    (psum_l1_hi_base_i),
      .psum_l1_lo_o         (psum_l1_lo[0]),
      .psum_l1_hi_o         (psum_l1_hi[0]),
      .slot_of_pos_o        (slot_of_pos[0]),
      .rd_ptr_o             (rd_ptr[0]),
      .apply_valid_o        (apply_valid[0]),
      .apply_source_o       (apply_source[0]),
      .apply_hyp_o          (apply_hyp[0]),
      .apply_active_o       (apply_active[0]),
      .stage_valid_i        (stage_valid_i),
      .stage_i              (stage_i),
      .stage_path_taken_o   (stage_path_taken[0]),
      .node_psum_done_o     (node_psum_done[0]),
      .sel_valid_i          (sel_valid_i),
      .sel_position_i       (sel_position_i),
      .sel_pass_i           (sel_pass_i),
      .end_valid_i          (end_valid_i),
      .end_kind_i           (end_kind_i),
      .end_status_i         (end_status_i),
      .res_valid_o          (res_valid[0]),
      .res_ready_i          (res_ready_i),
      .res_o                (res[0])
  );

  cfy_path_mutant u_mut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cand_start_i         (cand_start_i),
      .cfg_i                (cfg_i),
      .path_ready_o         (path_ready[1]),
      .surv_valid_i         (surv_valid_i),
      .surv_i               (surv_i),
      .surv_info_i          (surv_info_i),
      .pm_i                 (pm_i),
      .offset_i             (offset_i),
      .early_term_offset_i  (early_term_offset_i),
      .frozen_valid_i       (frozen_valid_i),
      .frozen_symbol_i      (frozen_symbol_i),
      .level_written_i      (level_written_i),
      .level_written_level_i(level_written_level_i),
      .psum_req_valid_i     (psum_req_valid_i),
      .psum_req_level_i     (psum_req_level_i),
      .psum_req_base_i      (psum_req_base_i),
      .psum_lanes_o         (psum_lanes[1]),
      .psum_l1_req_valid_i  (psum_l1_req_valid_i),
      .psum_l1_lo_base_i    (psum_l1_lo_base_i),
      .psum_l1_hi_base_i    (psum_l1_hi_base_i),
      .psum_l1_lo_o         (psum_l1_lo[1]),
      .psum_l1_hi_o         (psum_l1_hi[1]),
      .slot_of_pos_o        (slot_of_pos[1]),
      .rd_ptr_o             (rd_ptr[1]),
      .apply_valid_o        (apply_valid[1]),
      .apply_source_o       (apply_source[1]),
      .apply_hyp_o          (apply_hyp[1]),
      .apply_active_o       (apply_active[1]),
      .stage_valid_i        (stage_valid_i),
      .stage_i              (stage_i),
      .stage_path_taken_o   (stage_path_taken[1]),
      .node_psum_done_o     (node_psum_done[1]),
      .sel_valid_i          (sel_valid_i),
      .sel_position_i       (sel_position_i),
      .sel_pass_i           (sel_pass_i),
      .end_valid_i          (end_valid_i),
      .end_kind_i           (end_kind_i),
      .end_status_i         (end_status_i),
      .res_valid_o          (res_valid[1]),
      .res_ready_i          (res_ready_i),
      .res_o                (res[1])
  );

  // ==========================================================================
  // Neighbour protocol
  // ==========================================================================

  // Reset in the first cycle only. The valid of the staging register of
  // cfy_node is a register reset to zero, so it is low in the reset cycle
  // and in the first cycle after it. warm_q is set from the second cycle
  // after reset on.
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    if (rst_ni) begin
      warm_q <= 1'b1;
    end
  end

  always_comb begin
    assume (warm_q || !stage_valid_i);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The mutated register agrees in both copies from the second cycle after
  // reset, and its readers agree in every cycle
  always_comb begin
    if (rst_ni) begin
      if (warm_q) begin
        assert (u_orig.node_psum_written_q == u_mut.node_psum_written_q);
      end
      assert (u_orig.node_psum_write == u_mut.node_psum_write);
      if (stage_valid_i) begin
        assert (u_orig.node_psum_ok == u_mut.node_psum_ok);
      end
    end
  end

`ifdef CFY_MITER_OUTPUTS
  // Every output agrees in every cycle after reset. The update to the
  // survivor memory and the result beat are defined only with their valid.
  always_comb begin
    if (rst_ni) begin
      assert (path_ready[0] == path_ready[1]);
      assert (psum_lanes[0] == psum_lanes[1]);
      assert (psum_l1_lo[0] == psum_l1_lo[1]);
      assert (psum_l1_hi[0] == psum_l1_hi[1]);
      assert (slot_of_pos[0] == slot_of_pos[1]);
      assert (rd_ptr[0] == rd_ptr[1]);
      assert (apply_valid[0] == apply_valid[1]);
      assert (stage_path_taken[0] == stage_path_taken[1]);
      assert (node_psum_done[0] == node_psum_done[1]);
      assert (res_valid[0] == res_valid[1]);
      if (apply_valid[0]) begin
        assert (apply_source[0] == apply_source[1]);
        assert (apply_hyp[0] == apply_hyp[1]);
        assert (apply_active[0] == apply_active[1]);
      end
      if (res_valid[0]) begin
        assert (res[0] == res[1]);
      end
    end
  end
`endif

endmodule
