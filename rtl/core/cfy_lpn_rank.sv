// ============================================================================
// cfy_lpn_rank.sv : first pruning stage of one list position
// ============================================================================

`include "cfy_assert.svh"

module cfy_lpn_rank
  import cfy_pkg::*;
#(
    parameter int unsigned POSITION = 0,
    parameter int unsigned KEY_W    = 1 + PM_SUM_W + SLOT_W + HYP_W
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  logic                           valid_i,
    input  cost_t [HYP_MAX-1:0]            cost_i,
    input  logic  [HYP_MAX-1:0]            hyp_valid_i,
    input  logic  [    Q_W-1:0]            q_i,
    input  logic                           bit_symbol_i,
    input  pm_t                            pm_now_i,
    input  logic                           node_valid_i,
    input  cost_t [        1:0]            node_cost_i,
    input  logic                           active_i,
    output logic                           valid_o,
    output logic                           valid_next_o,
    output logic  [   LMAX-1:0][KEY_W-1:0] keys_o
);

  localparam int unsigned RANK_W = $clog2(HYP_MAX);

  typedef logic [RANK_W-1:0] rank_t;

  typedef struct packed {
    logic              invalid;
    pm_sum_t           sum;
    logic [SLOT_W-1:0] source;
    logic [HYP_W-1:0]  hyp;
  } lpn_key_t;

  logic     [HYP_MAX-1:0][HYP_MAX-1:0] precede;
  rank_t    [HYP_MAX-1:0]              rank_d;
  rank_t    [HYP_MAX-1:0]              rank_q;
  logic     [HYP_MAX-1:0][HYP_MAX-1:0] rank_hit;
  cost_t    [HYP_MAX-1:0]              cost_q;
  logic     [HYP_MAX-1:0]              hyp_valid_q;
  logic                                rank_valid_q;
  lpn_key_t [   LMAX-1:0]              key_d;
  pm_sum_t  [        1:0]              bit_sum;
  lpn_key_t [   LMAX-1:0]              bit_key;
  pm_sum_t  [        1:0]              node_sum;
  lpn_key_t [   LMAX-1:0]              node_key;
  lpn_key_t [   LMAX-1:0]              key_q;
  logic                                key_valid_d;
  logic                                key_valid_q;
  logic                                bit_valid;
  logic                                slow_valid;

  // The position flag is taken from the list state register and applied
  // where the keys are formed. Taken with the costs, it would come from the
  // merged list in a release cycle and lengthen the ranking.

  // A symbol of one bit is ranked and placed in the cycle of its costs
  assign bit_valid  = valid_i && bit_symbol_i;
  assign slow_valid = valid_i && !bit_symbol_i;

  // ==========================================================================
  // Cycle 1: all-pairs ranking on (invalid, cost, h)
  // ==========================================================================

  // Invalid hypotheses share one key, so they order by h behind every valid
  // one. The costs are compared alone and the valid flags select the result,
  // so that the flags from screening do not enter the comparators.
  always_comb begin
    precede = '0;
    for (int i = 0; i < HYP_MAX; i++) begin
      for (int j = i + 1; j < HYP_MAX; j++) begin
        precede[i][j] = hyp_valid_i[i] ? (!hyp_valid_i[j] || cost_i[i] <= cost_i[j])
                                       : !hyp_valid_i[j];
      end
    end
  end

  // Hypotheses ahead of each one, counted by a tree of adders
  always_comb begin
    for (int h = 0; h < HYP_MAX; h++) begin
      rank_t [HYP_MAX-1:0] count;
      for (int i = 0; i < HYP_MAX; i++) begin
        if (i < h) begin
          count[i] = rank_t'(precede[i][h]);
        end else if (i > h) begin
          count[i] = rank_t'(!precede[h][i]);
        end else begin
          count[i] = '0;
        end
      end
      for (int step = 1; step < HYP_MAX; step = 2 * step) begin
        for (int i = 0; i + step < HYP_MAX; i = i + 2 * step) begin
          count[i] = count[i] + count[i+step];
        end
      end
      rank_d[h] = count[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_valid_q <= 1'b0;
    end else begin
      rank_valid_q <= slow_valid && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slow_valid) begin
      rank_q      <= rank_d;
      cost_q      <= cost_i;
      hyp_valid_q <= hyp_valid_i;
    end
  end

  // ==========================================================================
  // Cycle 2: placement by rank and PM addition
  // ==========================================================================

  always_comb begin
    for (int r = 0; r < HYP_MAX; r++) begin
      for (int h = 0; h < HYP_MAX; h++) begin
        rank_hit[r][h] = rank_q[h] == rank_t'(r);
      end
    end
  end

  // The PM and the position flag are read here, a cycle after the costs, so
  // that a release in the cycle of the costs has already landed in the PM
  // and active_i. A node update that came with the costs is released in
  // this cycle, so the PM is taken with it.
  always_comb begin
    for (int r = 0; r < LMAX; r++) begin
      logic              pick_valid;
      cost_t             pick_cost;
      logic  [HYP_W-1:0] pick_hyp;
      pick_valid = 1'b0;
      pick_cost  = '0;
      pick_hyp   = '0;
      for (int h = 0; h < HYP_MAX; h++) begin
        if (rank_hit[r][h]) begin
          pick_valid = pick_valid | hyp_valid_q[h];
          pick_cost  = pick_cost | cost_q[h];
          pick_hyp   = pick_hyp | HYP_W'(h);
        end
      end
      if (pick_valid && active_i && (Q_W'(r) < q_i)) begin
        key_d[r].invalid = 1'b0;
        key_d[r].sum     = pm_sum_t'(pm_now_i) + pm_sum_t'(pick_cost);
        key_d[r].source  = SLOT_W'(POSITION);
        key_d[r].hyp     = pick_hyp;
      end else begin
        key_d[r] = '1;
      end
    end
  end

  // ==========================================================================
  // Symbol of one bit
  // ==========================================================================

  // Two hypotheses, ordered by one compare. The PM is taken with an
  // all-frozen update of the same cycle, because the costs of the previous
  // symbol may have arrived only one cycle earlier. Both sums are formed
  // beside the compare, so that the adder does not follow it.
  always_comb begin
    logic             second_first;
    logic [HYP_W-1:0] pick_hyp;
    for (int h = 0; h < 2; h++) begin
      bit_sum[h] = pm_sum_t'(pm_now_i) + pm_sum_t'(cost_i[h]);
    end
    second_first = !precede[0][1];
    for (int r = 0; r < LMAX; r++) begin
      pick_hyp = HYP_W'((r == 0) ? second_first : !second_first);
      if (r < 2 && active_i && hyp_valid_i[pick_hyp] && (Q_W'(r) < q_i)) begin
        bit_key[r].invalid = 1'b0;
        bit_key[r].sum     = bit_sum[pick_hyp[0]];
        bit_key[r].source  = SLOT_W'(POSITION);
        bit_key[r].hyp     = pick_hyp;
      end else begin
        bit_key[r] = '1;
      end
    end
  end

  // ==========================================================================
  // One-bit decision of a fast node
  // ==========================================================================

  // Hypotheses 0 and 1 of an active position are both valid, whatever the
  // symbol size. The decision takes the same cycle as a symbol of one bit.
  always_comb begin
    logic             second_first;
    logic [HYP_W-1:0] pick_hyp;
    for (int h = 0; h < 2; h++) begin
      node_sum[h] = pm_sum_t'(pm_now_i) + pm_sum_t'(node_cost_i[h]);
    end
    second_first = node_cost_i[1] < node_cost_i[0];
    for (int r = 0; r < LMAX; r++) begin
      pick_hyp = HYP_W'((r == 0) ? second_first : !second_first);
      if (r < 2 && active_i && (Q_W'(r) < q_i)) begin
        node_key[r].invalid = 1'b0;
        node_key[r].sum     = node_sum[pick_hyp[0]];
        node_key[r].source  = SLOT_W'(POSITION);
        node_key[r].hyp     = pick_hyp;
      end else begin
        node_key[r] = '1;
      end
    end
  end

  // ==========================================================================
  // Key register
  // ==========================================================================

  assign key_valid_d = (rank_valid_q || bit_valid || node_valid_i) && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_q <= 1'b0;
    end else begin
      key_valid_q <= key_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bit_valid) begin
      key_q <= bit_key;
    end else if (node_valid_i) begin
      key_q <= node_key;
    end else if (rank_valid_q) begin
      key_q <= key_d;
    end
  end

  assign valid_o      = key_valid_q;
  assign valid_next_o = key_valid_d;
  assign keys_o       = key_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ELAB_ASSERT(g_key_width_check, KEY_W == $bits(lpn_key_t),
                   "cfy_lpn_rank: KEY_W does not match the key layout")

  for (genvar r = 0; r < HYP_MAX; r++) begin : g_chk_rank
    `CFY_ASSERT(a_rank_unique, rank_valid_q |-> $onehot(rank_hit[r]))
  end

  `CFY_ASSERT_NEVER(a_bit_overlap, bit_valid && rank_valid_q)
  `CFY_ASSERT_NEVER(a_node_overlap, node_valid_i && (rank_valid_q || valid_i))
  `CFY_ASSERT(a_bit_range, bit_valid |-> hyp_valid_i[HYP_MAX-1:2] == '0)

endmodule
