// ============================================================================
// cfy_ptr_fv.sv : formal harness of the slot table and read pointers
// ============================================================================

module cfy_ptr_fv
  import cfy_pkg::*;
#(
    parameter int unsigned SLOTS       = 4,
    parameter int unsigned LEVEL_COUNT = 3
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    cand_start_i,
    input logic                    surv_valid_i,
    input survivor_t [  SLOTS-1:0] surv_i,
    input logic                    surv_all_frozen_i,
    input logic                    level_written_i,
    input logic      [LEVEL_W-1:0] level_written_level_i,
    input logic      [LEVEL_W-1:0] watch_level_i,
    input logic      [  SLOTS-1:0] write_tag_i
);

  typedef logic [SLOT_W-1:0] slot_t;

  logic [SLOTS-1:0][     SLOT_W-1:0]             slot_of_pos;
  logic [SLOTS-1:0][     SLOT_W-1:0]             pos_of_slot;
  logic [SLOTS-1:0][LEVEL_COUNT-1:0][SLOT_W-1:0] rd_ptr;
  logic                                          apply_valid;
  logic [SLOTS-1:0][     SLOT_W-1:0]             apply_source;
  logic [SLOTS-1:0][      HYP_W-1:0]             apply_hyp;
  logic [SLOTS-1:0]                              apply_active;

  cfy_ptr #(
      .SLOTS      (SLOTS),
      .LEVEL_COUNT(LEVEL_COUNT)
  ) u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cand_start_i         (cand_start_i),
      .surv_valid_i         (surv_valid_i),
      .surv_i               (surv_i),
      .surv_all_frozen_i    (surv_all_frozen_i),
      .level_written_i      (level_written_i),
      .level_written_level_i(level_written_level_i),
      .slot_of_pos_o        (slot_of_pos),
      .pos_of_slot_o        (pos_of_slot),
      .rd_ptr_o             (rd_ptr),
      .apply_valid_o        (apply_valid),
      .apply_source_o       (apply_source),
      .apply_hyp_o          (apply_hyp),
      .apply_active_o       (apply_active)
  );

  // ==========================================================================
  // Reset at the first step
  // ==========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // ==========================================================================
  // Watched level
  // ==========================================================================

  // The level is chosen freely at the first step and then held, so the proof
  // covers every level while the ghost state tracks only one.
  logic [LEVEL_W-1:0] watch_level_q;

  always_ff @(posedge clk_i) watch_level_q <= watch_level_i;

  always_comb begin
    assume (32'(watch_level_i) < LEVEL_COUNT);
    if (!first_q) assume (watch_level_i == watch_level_q);
  end

  // ==========================================================================
  // Ghost paths and properties
  // ==========================================================================

  logic [SLOTS-1:0] live;

  cfy_ptr_chk #(
      .SLOTS      (SLOTS),
      .LEVEL_COUNT(LEVEL_COUNT),
      .DATA_W     (1)
  ) u_chk (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cand_start_i         (cand_start_i),
      .surv_valid_i         (surv_valid_i),
      .surv_i               (surv_i),
      .surv_all_frozen_i    (surv_all_frozen_i),
      .level_written_i      (level_written_i),
      .level_written_level_i(level_written_level_i),
      .slot_of_pos_o        (slot_of_pos),
      .rd_ptr_o             (rd_ptr),
      .watch_level_i        (watch_level_i),
      .write_data_i         (write_tag_i),
      .live_o               (live)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Pruning keeps position 0, packs the survivors from position 0 and draws
  // every survivor from a live path.
  always_comb begin
    if (rst_ni && surv_valid_i && !surv_all_frozen_i) begin
      assume (surv_i[0].active);
      for (int i = 0; i < SLOTS; i++) begin
        if (i > 0) assume (!surv_i[i].active || surv_i[i-1].active);
        if (surv_i[i].active) begin
          assume (32'(surv_i[i].source) < SLOTS);
          assume (live[surv_i[i].source[$clog2(SLOTS)-1:0]]);
        end
      end
    end
  end

  // ==========================================================================
  // Induction lemmas
  // ==========================================================================

  // These hold in every reached state and make the properties provable by
  // k-induction. The slot table, its inverse and its one-hot copy agree, the
  // design applies a decision exactly when the checker expects one, and a
  // level written in the last cycle points every slot at itself.
  always_comb begin
    if (rst_ni && u_chk.checking_q) begin
      for (int p = 0; p < SLOTS; p++) begin
        assert (u_dut.pos_of_slot_q[slot_of_pos[p][$clog2(SLOTS)-1:0]] == SLOT_W'(p));
      end
      assert (u_dut.apply_q == u_chk.decision_q);
      for (int s = 0; s < SLOTS; s++) begin
        assert (u_dut.pos_hot_q[s] == SLOTS'(1) << u_dut.pos_of_slot_q[s]);
      end
      for (int s = 0; s < SLOTS; s++) begin
        assert (slot_of_pos[pos_of_slot[s][$clog2(SLOTS)-1:0]] == SLOT_W'(s));
      end
      if (u_chk.written_q) begin
        for (int s = 0; s < SLOTS; s++) assert (rd_ptr[s][watch_level_i] == SLOT_W'(s));
      end
    end
  end

  logic unused_apply;

  assign unused_apply = ^{apply_valid, apply_source, apply_hyp, apply_active, pos_of_slot};

endmodule
