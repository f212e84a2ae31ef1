// ============================================================================
// cfy_node_sum.sv : fast-node segmented sums and parity
// ============================================================================

`include "cfy_assert.svh"

module cfy_node_sum
  import cfy_pkg::*;
#(
    parameter int unsigned MAG_W = MSG_W - 1,
    parameter int unsigned SUM_W = MAG_W + LOG2_NMAX - 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  logic                           start_i,
    input  logic [L_LOG2_W-1:0]            l_log2_i,
    // chunk in its capture cycle, masked to the node's lanes
    input  logic                           lane_valid_i,
    input  logic                           lane_first_i,
    input  logic                           lane_last_i,
    input  logic [   LANES-1:0][MAG_W-1:0] lane_mag_i,
    input  logic [   LANES-1:0]            lane_hard_i,
    // per slot, accumulated over the node's chunks
    output logic                           ready_o,
    output logic [    LMAX-1:0][SUM_W-1:0] sum0_o,
    output logic [    LMAX-1:0][SUM_W-1:0] sum1_o,
    output logic [    LMAX-1:0]            parity_o
);

  localparam int unsigned GROUPS = LMAX;
  localparam int unsigned GROUP_LANES = MIN_SLOT_LANES;
  localparam int unsigned GROUP_SUM_W = MAG_W + MIN_SLOT_LOG2;
  localparam int unsigned SLOT_SUM_W = MAG_W + LANE_IDX_W;

  typedef logic [GROUP_SUM_W-1:0] group_sum_t;
  typedef logic [SLOT_SUM_W-1:0] slot_sum_t;

  // ==========================================================================
  // Stage one: 16-lane groups
  // ==========================================================================

  logic                         group_valid_q;
  logic                         group_first_q;
  logic                         group_last_q;
  group_sum_t [     GROUPS-1:0] group0_q;
  group_sum_t [     GROUPS-1:0] group1_q;
  logic       [     GROUPS-1:0] group_parity_q;
  group_sum_t [     GROUPS-1:0] group0;
  group_sum_t [     GROUPS-1:0] group1;
  logic       [     GROUPS-1:0] group_parity;

  // Hard decisions and magnitudes are zero outside the node, so every lane
  // can be summed without its mask. Each group sums as a balanced tree.
  group_sum_t [GROUP_LANES-1:0] tree0;
  group_sum_t [GROUP_LANES-1:0] tree1;
  logic       [GROUP_LANES-1:0] tree_parity;

  always_comb begin
    tree0       = '0;
    tree1       = '0;
    tree_parity = '0;
    for (int g = 0; g < GROUPS; g++) begin
      for (int k = 0; k < GROUP_LANES; k++) begin
        tree0[k] = lane_hard_i[g*GROUP_LANES+k] ? GROUP_SUM_W'(lane_mag_i[g*GROUP_LANES+k]) : '0;
        tree1[k] = lane_hard_i[g*GROUP_LANES+k] ? '0 : GROUP_SUM_W'(lane_mag_i[g*GROUP_LANES+k]);
        tree_parity[k] = lane_hard_i[g*GROUP_LANES+k];
      end
      for (int d = 1; d <= MIN_SLOT_LOG2; d++) begin
        for (int i = 0; i < (GROUP_LANES >> d); i++) begin
          tree0[i]       = tree0[2*i] + tree0[2*i+1];
          tree1[i]       = tree1[2*i] + tree1[2*i+1];
          tree_parity[i] = tree_parity[2*i] ^ tree_parity[2*i+1];
        end
      end
      group0[g]       = tree0[0];
      group1[g]       = tree1[0];
      group_parity[g] = tree_parity[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
      group_first_q <= 1'b0;
      group_last_q  <= 1'b0;
    end else if (clear_i) begin
      group_valid_q <= 1'b0;
      group_first_q <= 1'b0;
      group_last_q  <= 1'b0;
    end else begin
      group_valid_q <= lane_valid_i;
      group_first_q <= lane_valid_i && lane_first_i;
      group_last_q  <= lane_valid_i && lane_last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_valid_i) begin
      group0_q       <= group0;
      group1_q       <= group1;
      group_parity_q <= group_parity;
    end
  end

  // ==========================================================================
  // Stage two: slot segments and accumulation
  // ==========================================================================

  // Level d of the tree sums 2^d groups, so a slot of LANES / L lanes takes
  // level LOG2_LMAX - log2 L.
  slot_sum_t [LOG2_LMAX:0][GROUPS-1:0] level0;
  slot_sum_t [LOG2_LMAX:0][GROUPS-1:0] level1;
  logic      [LOG2_LMAX:0][GROUPS-1:0] level_parity;
  slot_sum_t [ GROUPS-1:0]             segment0;
  slot_sum_t [ GROUPS-1:0]             segment1;
  logic      [ GROUPS-1:0]             segment_parity;

  always_comb begin
    level0       = '0;
    level1       = '0;
    level_parity = '0;
    for (int g = 0; g < GROUPS; g++) begin
      level0[0][g]       = SLOT_SUM_W'(group0_q[g]);
      level1[0][g]       = SLOT_SUM_W'(group1_q[g]);
      level_parity[0][g] = group_parity_q[g];
    end
    for (int d = 1; d <= LOG2_LMAX; d++) begin
      for (int i = 0; i < (GROUPS >> d); i++) begin
        level0[d][i]       = level0[d-1][2*i] + level0[d-1][2*i+1];
        level1[d][i]       = level1[d-1][2*i] + level1[d-1][2*i+1];
        level_parity[d][i] = level_parity[d-1][2*i] ^ level_parity[d-1][2*i+1];
      end
    end
    segment0       = '0;
    segment1       = '0;
    segment_parity = '0;
    for (int l = 0; l <= LOG2_LMAX; l++) begin
      if (l_log2_i == L_LOG2_W'(l)) begin
        for (int s = 0; s < (1 << l); s++) begin
          segment0[s]       = level0[LOG2_LMAX-l][s];
          segment1[s]       = level1[LOG2_LMAX-l][s];
          segment_parity[s] = level_parity[LOG2_LMAX-l][s];
        end
      end
    end
  end

  // The sums are kept whole. Every term is non-negative, so saturating the
  // total where it is used gives the same value as saturating every step.
  // The first chunk of a node loads the sums instead of adding to them, so
  // that a node can start while the last chunk of the one before is still
  // in the two stages.
  logic [LMAX-1:0][SUM_W-1:0] sum0_q;
  logic [LMAX-1:0][SUM_W-1:0] sum1_q;
  logic [LMAX-1:0]            parity_q;
  logic                       ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum0_q   <= '0;
      sum1_q   <= '0;
      parity_q <= '0;
    end else if (group_valid_q) begin
      for (int s = 0; s < LMAX; s++) begin
        sum0_q[s]   <= (group_first_q ? '0 : sum0_q[s]) + SUM_W'(segment0[s]);
        sum1_q[s]   <= (group_first_q ? '0 : sum1_q[s]) + SUM_W'(segment1[s]);
        parity_q[s] <= (group_first_q ? 1'b0 : parity_q[s]) ^ segment_parity[s];
      end
    end
  end

  // Ready is set by the chunk that lane_last_i marks, and cleared at every
  // node start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else if (clear_i || start_i) begin
      ready_q <= 1'b0;
    end else if (group_valid_q && group_last_q) begin
      ready_q <= 1'b1;
    end
  end

  assign ready_o  = ready_q;
  assign sum0_o   = sum0_q;
  assign sum1_o   = sum1_q;
  assign parity_o = parity_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ELAB_ASSERT(g_elab_groups, GROUPS * GROUP_LANES == LANES, "groups must tile the lanes")

  for (genvar s = 0; s < LMAX; s++) begin : g_chk_sum
    `CFY_ASSERT(a_sum_range,
                group_valid_q && !group_first_q |-> 32'(sum0_q[s]) + 32'(segment0[s]) < (32'd1 << SUM_W)
                && 32'(sum1_q[s]) + 32'(segment1[s]) < (32'd1 << SUM_W))
  end

  `CFY_ASSERT_NEVER(a_chunk_after_last, group_valid_q && ready_q)
  `CFY_ASSERT_NEVER(a_start_with_last, start_i && group_valid_q && group_last_q)
  `CFY_ASSERT_KNOWN(a_known_ctrl, {lane_valid_i, group_valid_q, ready_q})

endmodule
