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
  // Ghost paths
  // ==========================================================================

  // data_q is the watched level's data in each physical slot, written with a
  // free tag on every write of that level. expect_q is what the path at each
  // list position must read, copied eagerly from its source on every
  // decision. A level write reaches expect_q one cycle late, through the slot
  // table of the cycle after the write, because the write may follow a fork
  // in the same edge.
  logic  [SLOTS-1:0] data_q;
  logic  [SLOTS-1:0] expect_q;
  logic  [SLOTS-1:0] active_q;
  logic              decision_q;
  logic  [SLOTS-1:0] decision_active_q;
  slot_t [SLOTS-1:0] decision_source_q;
  logic              written_q;

  logic              write_now;
  logic  [SLOTS-1:0] data_d;
  logic  [SLOTS-1:0] expect_base;
  logic  [SLOTS-1:0] expect_d;
  logic  [SLOTS-1:0] active_d;
  logic  [SLOTS-1:0] live;

  assign write_now = level_written_i && level_written_level_i == watch_level_i;

  always_comb begin
    data_d = write_now ? write_tag_i : data_q;

    for (int p = 0; p < SLOTS; p++) begin
      expect_base[p] = written_q ? data_q[slot_of_pos[p][$clog2(SLOTS)-1:0]] : expect_q[p];
    end

    expect_d = expect_base;
    active_d = active_q;
    live     = active_q;
    if (decision_q) begin
      active_d = decision_active_q;
      live     = decision_active_q;
      for (int i = 0; i < SLOTS; i++) begin
        if (decision_active_q[i]) begin
          expect_d[i] = expect_base[decision_source_q[i][$clog2(SLOTS)-1:0]];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      data_q     <= '0;
      expect_q   <= '0;
      active_q   <= SLOTS'(1);
      decision_q <= 1'b0;
      written_q  <= 1'b0;
    end else if (cand_start_i) begin
      data_q     <= data_d;
      expect_q   <= data_d;
      active_q   <= SLOTS'(1);
      decision_q <= 1'b0;
      written_q  <= 1'b0;
    end else begin
      data_q     <= data_d;
      expect_q   <= expect_d;
      active_q   <= active_d;
      decision_q <= surv_valid_i && !surv_all_frozen_i;
      written_q  <= write_now;
      for (int i = 0; i < SLOTS; i++) begin
        decision_active_q[i] <= surv_i[i].active;
        decision_source_q[i] <= surv_i[i].source;
      end
    end
  end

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
  // Properties
  // ==========================================================================

  logic checking_q = 1'b0;

  always_ff @(posedge clk_i) checking_q <= rst_ni;

  always_comb begin
    if (checking_q && rst_ni) begin
      // The slot table is a permutation
      for (int p = 0; p < SLOTS; p++) begin
        assert (32'(slot_of_pos[p]) < SLOTS);
        for (int q = p + 1; q < SLOTS; q++) assert (slot_of_pos[p] != slot_of_pos[q]);
      end

      // Every read pointer of a live path names a slot holding that path's data
      for (int p = 0; p < SLOTS; p++) begin
        if (active_q[p] && !written_q) begin
          assert (32'(rd_ptr[slot_of_pos[p]][watch_level_q]) < SLOTS);
          assert (data_q[rd_ptr[slot_of_pos[p]][watch_level_q][$clog2(SLOTS)-1:0]] == expect_q[p]);
        end
      end
    end
  end

  logic unused_apply;

  assign unused_apply = ^{apply_valid, apply_source, apply_hyp, apply_active};

endmodule
