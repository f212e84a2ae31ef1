// ============================================================================
// cfy_ptr_chk.sv : path ownership checker of cfy_ptr, one level
// ============================================================================

`include "cfy_fv.svh"

module cfy_ptr_chk
  import cfy_pkg::*;
#(
    parameter int unsigned SLOTS       = LMAX,
    parameter int unsigned LEVEL_COUNT = LEVELS,
    parameter int unsigned DATA_W      = 1
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 cand_start_i,
    input  logic                                                 surv_valid_i,
    input  survivor_t [  SLOTS-1:0]                              surv_i,
    input  logic                                                 surv_all_frozen_i,
    input  logic                                                 level_written_i,
    input  logic      [LEVEL_W-1:0]                              level_written_level_i,
    input  logic      [  SLOTS-1:0][     SLOT_W-1:0]             slot_of_pos_o,
    input  logic      [  SLOTS-1:0][LEVEL_COUNT-1:0][SLOT_W-1:0] rd_ptr_o,
    input  logic      [LEVEL_W-1:0]                              watch_level_i,
    input  logic      [  SLOTS-1:0][     DATA_W-1:0]             write_data_i,
    output logic      [  SLOTS-1:0]                              live_o
);

  localparam int unsigned INDEX_W = $clog2(SLOTS);

  typedef logic [DATA_W-1:0] data_t;

  // ==========================================================================
  // Ghost paths
  // ==========================================================================

  // data_q holds what each physical slot holds at the watched level, and
  // expect_q what the path at each list position must read back. A decision
  // copies the expectation of its source eagerly. A level write reaches
  // expect_q one cycle late, through the slot table of the next cycle,
  // because the write may follow a fork in the same edge.
  data_t [SLOTS-1:0]             data_q;
  data_t [SLOTS-1:0]             expect_q;
  logic  [SLOTS-1:0]             active_q;
  logic                          decision_q;
  logic  [SLOTS-1:0]             decision_active_q;
  logic  [SLOTS-1:0][SLOT_W-1:0] decision_source_q;
  logic                          written_q;
  logic                          checking_q;

  logic                          write_now;
  data_t [SLOTS-1:0]             data_d;
  data_t [SLOTS-1:0]             expect_base;
  data_t [SLOTS-1:0]             expect_d;
  logic  [SLOTS-1:0]             active_d;

  assign write_now = level_written_i && level_written_level_i == watch_level_i;

  always_comb begin
    data_d = write_now ? write_data_i : data_q;

    for (int p = 0; p < SLOTS; p++) begin
      expect_base[p] = written_q ? data_q[slot_of_pos_o[p][INDEX_W-1:0]] : expect_q[p];
    end

    expect_d = expect_base;
    active_d = active_q;
    live_o   = active_q;
    if (decision_q) begin
      active_d = decision_active_q;
      live_o   = decision_active_q;
      for (int i = 0; i < SLOTS; i++) begin
        if (decision_active_q[i]) begin
          expect_d[i] = expect_base[decision_source_q[i][INDEX_W-1:0]];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q            <= '0;
      expect_q          <= '0;
      active_q          <= SLOTS'(1);
      decision_q        <= 1'b0;
      decision_active_q <= '0;
      decision_source_q <= '0;
      written_q         <= 1'b0;
      checking_q        <= 1'b0;
    end else begin
      checking_q <= 1'b1;
      data_q     <= data_d;
      if (cand_start_i) begin
        expect_q   <= data_d;
        active_q   <= SLOTS'(1);
        decision_q <= 1'b0;
        written_q  <= 1'b0;
      end else begin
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
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  for (genvar p = 0; p < SLOTS; p++) begin : g_pos
    logic [SLOT_W-1:0] slot;
    logic [SLOT_W-1:0] pointer;

    assign slot    = slot_of_pos_o[p];
    assign pointer = rd_ptr_o[slot[INDEX_W-1:0]][watch_level_i];

    // the slot table stays a permutation
    `CFY_FV_ASSERT(a_slot_range, !checking_q || 32'(slot) < SLOTS)
    for (genvar q = p + 1; q < SLOTS; q++) begin : g_other
      `CFY_FV_ASSERT(a_slot_unique, !checking_q || slot != slot_of_pos_o[q])
    end

    // every live path reads its own data, so none is lost or duplicated
    `CFY_FV_ASSERT(a_ptr_range, !checking_q || !active_q[p] || written_q || 32'(pointer) < SLOTS)
    `CFY_FV_ASSERT(
        a_ptr_data,
        !checking_q || !active_q[p] || written_q || data_q[pointer[INDEX_W-1:0]] == expect_q[p])
  end

endmodule
