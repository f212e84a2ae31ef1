// ============================================================================
// cfy_lpn_norm.sv : path-metric normalization and list state
// ============================================================================

`include "cfy_assert.svh"

module cfy_lpn_norm
  import cfy_pkg::*;
#(
    parameter int unsigned KEY_W = 1 + PM_SUM_W + SLOT_W + HYP_W
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                cand_start_i,
    input  logic      [L_LOG2_W-1:0]            l_log2_i,
    // merged list of a symbol with an information bit
    input  logic                                merge_valid_i,
    input  logic      [    LMAX-1:0][KEY_W-1:0] merge_keys_i,
    input  sym_info_t                           merge_info_i,
    // best key and valid flag of every list size's tree, and the flag of
    // the next cycle
    input  logic      [ LOG2_LMAX:0]            list_valid_i,
    input  logic      [ LOG2_LMAX:0]            list_valid_next_i,
    input  logic      [ LOG2_LMAX:0][KEY_W-1:0] list_best_i,
    // all-frozen symbol or node update
    input  logic                                frozen_valid_i,
    input  pm_t       [    LMAX-1:0]            frozen_cost_i,
    input  sym_info_t                           frozen_info_i,
    // list state
    output logic                                surv_valid_o,
    output survivor_t [    LMAX-1:0]            surv_o,
    output sym_info_t                           surv_info_o,
    output pm_t       [    LMAX-1:0]            pm_o,
    output pm_t       [    LMAX-1:0]            pm_now_o,
    output logic      [OFFSET_W-1:0]            offset_o,
    output logic      [    LMAX-1:0]            pos_active_o,
    output logic      [    LMAX-1:0]            pos_state_o
);

  localparam int unsigned DIFF_W = PM_SUM_W + 1;
  localparam int unsigned LOW_W = PM_SUM_W;
  localparam int unsigned HIGH_W = OFFSET_W - LOW_W;
  localparam int unsigned SPLIT_W = LOW_W / 2;

  typedef struct packed {
    logic              invalid;
    pm_sum_t           sum;
    logic [SLOT_W-1:0] source;
    logic [HYP_W-1:0]  hyp;
  } lpn_key_t;

  lpn_key_t  [    LMAX-1:0]               merge_key;
  logic      [    LMAX-1:0]               merge_active;
  pm_sum_t                                merge_least;
  pm_t       [    LMAX-1:0]               merge_pm;
  survivor_t [    LMAX-1:0]               merge_surv;
  lpn_key_t  [ LOG2_LMAX:0]               list_best;
  logic      [ LOG2_LMAX:0][OFFSET_W-1:0] list_offset;
  logic      [OFFSET_W-1:0]               merge_offset;

  pm_sum_t   [    LMAX-1:0]               frozen_sum;
  pm_sum_t   [    LMAX-1:0]               frozen_sum_d;
  logic      [    LMAX-1:0][    LMAX-1:0] frozen_ahead;
  logic      [    LMAX-1:0]               frozen_best;
  logic      [    LMAX-1:0]               frozen_best_d;
  pm_t       [    LMAX-1:0]               frozen_pm;
  survivor_t [    LMAX-1:0]               frozen_surv;
  logic      [OFFSET_W-1:0]               frozen_offset;

  logic                                   frozen_valid_q;
  logic                                   frozen_out_q;
  logic                                   frozen_pm_now_q;
  logic                                   frozen_pm_q;
  logic                                   frozen_offset_q;
  pm_sum_t   [    LMAX-1:0]               frozen_sum_q;
  logic      [    LMAX-1:0]               frozen_best_q;
  sym_info_t                              frozen_info_q;
  pm_t       [    LMAX-1:0]               pm_d;
  pm_t       [    LMAX-1:0]               pm_q;
  logic      [OFFSET_W-1:0]               offset_d;
  logic      [OFFSET_W-1:0]               offset_q;
  logic      [    HIGH_W:0]               offset_high_inc_q;
  logic      [   LOW_W-1:0]               offset_low;
  logic      [  HIGH_W-1:0]               offset_high;
  logic      [    LMAX-1:0]               pos_active_d;
  logic      [    LMAX-1:0]               pos_active_q;
  logic      [    LMAX-1:0]               pm_zero;
  logic      [    LMAX-1:0]               limit_q;

  logic                                   release_state_q;
  logic      [ LOG2_LMAX:1]               offset_select_q;
  logic                                   release_valid_q;
  logic                                   release_surv_q;
  logic                                   release_info_q;
  logic                                   release_pm_q;
  logic                                   release_offset_q;
  logic                                   release_active_q;

  function automatic pm_t sat_pm(input logic [DIFF_W-1:0] value);
    return (value > DIFF_W'(PM_MAX)) ? pm_t'(PM_MAX) : pm_t'(value);
  endfunction

  // The offset is added in two parts. The low part takes the sum, and the
  // high part only selects between its registered value and that value plus
  // one, so that no carry runs through it after the sum is known. The low
  // part is a carry-select adder in turn, its upper half summed for both
  // carries of the lower half.
  function automatic logic [LOW_W:0] offset_low_sum(input logic [LOW_W-1:0] base_low,
                                                    input pm_sum_t sum);
    logic [        SPLIT_W:0] lower;
    logic [LOW_W-SPLIT_W-1:0] upper_base;
    logic [LOW_W-SPLIT_W-1:0] upper_sum;
    logic [  LOW_W-SPLIT_W:0] upper;
    upper_base = base_low[LOW_W-1:SPLIT_W];
    upper_sum = sum[LOW_W-1:SPLIT_W];
    lower = (SPLIT_W + 1)'(base_low[SPLIT_W-1:0]) + (SPLIT_W + 1)'(sum[SPLIT_W-1:0]);
    if (lower[SPLIT_W]) begin
      upper = (LOW_W - SPLIT_W + 1)'(upper_base) + (LOW_W - SPLIT_W + 1)'(upper_sum) +
          (LOW_W - SPLIT_W + 1)'(1);
    end else begin
      upper = (LOW_W - SPLIT_W + 1)'(upper_base) + (LOW_W - SPLIT_W + 1)'(upper_sum);
    end
    return {upper, lower[SPLIT_W-1:0]};
  endfunction

  function automatic logic [OFFSET_W-1:0] offset_carry(input logic [HIGH_W-1:0] base_high,
                                                       input logic [HIGH_W:0] base_high_inc,
                                                       input logic [LOW_W:0] low_sum);
    logic [HIGH_W:0] high;
    high = low_sum[LOW_W] ? base_high_inc : {1'b0, base_high};
    return high[HIGH_W] ? OFFSET_W'(OFFSET_MAX) : {high[HIGH_W-1:0], low_sum[LOW_W-1:0]};
  endfunction

  // ==========================================================================
  // Release flag copies
  // ==========================================================================

  // The release flag selects several hundred bits here, so the list state,
  // each output and the offset select take their own registered copy of it.
  // The copies are loaded from the next value of the tree valids and equal
  // merge_valid_i and list_valid_i in every cycle, which are left to the
  // checks. keep stops synthesis from merging the copies back into one flop.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_state_q  <= 1'b0;
      offset_select_q  <= '0;
      release_valid_q  <= 1'b0;
      release_surv_q   <= 1'b0;
      release_info_q   <= 1'b0;
      release_pm_q     <= 1'b0;
      release_offset_q <= 1'b0;
      release_active_q <= 1'b0;
    end else begin
      release_state_q  <= |list_valid_next_i;
      offset_select_q  <= list_valid_next_i[LOG2_LMAX:1];
      release_valid_q  <= |list_valid_next_i;
      release_surv_q   <= |list_valid_next_i;
      release_info_q   <= |list_valid_next_i;
      release_pm_q     <= |list_valid_next_i;
      release_offset_q <= |list_valid_next_i;
      release_active_q <= |list_valid_next_i;
    end
  end

  // ==========================================================================
  // Symbol with an information bit
  // ==========================================================================

  // The list size only changes at candidate start, so its position limit
  // is registered there and kept out of the path to the survivors.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= LMAX'(1);
    end else if (cand_start_i) begin
      for (int i = 0; i < LMAX; i++) begin
        limit_q[i] <= i < (1 << l_log2_i);
      end
    end
  end

  // The best key of a released list is never invalid, so its sum is taken
  // without a check
  assign merge_key   = merge_keys_i;
  assign merge_least = merge_key[0].sum;

  always_comb begin
    for (int i = 0; i < LMAX; i++) begin
      merge_active[i] = !merge_key[i].invalid && limit_q[i];
      merge_pm[i] = merge_active[i] ? sat_pm(DIFF_W'(merge_key[i].sum) - DIFF_W'(merge_least)) : '0;
      merge_surv[i].active = merge_active[i];
      merge_surv[i].source = merge_active[i] ? merge_key[i].source : '0;
      merge_surv[i].hyp = merge_active[i] ? merge_key[i].hyp : '0;
    end
  end

  // The offset is summed for every list size and selected after the adder,
  // so that the late valid flags of the trees stay out of the carry chain.
  assign list_best = list_best_i;

  always_comb begin
    for (int n = 0; n <= LOG2_LMAX; n++) begin
      list_offset[n] = offset_carry(offset_high, offset_high_inc_q,
                                    offset_low_sum(offset_low, list_best[n].sum));
    end

    merge_offset = list_offset[0];
    for (int n = 1; n <= LOG2_LMAX; n++) begin
      if (offset_select_q[n]) begin
        merge_offset = list_offset[n];
      end
    end
  end

  // ==========================================================================
  // All-frozen symbol and node update
  // ==========================================================================

  // The sums are registered first, from the PMs being written in the same
  // cycle, so that a symbol arriving in the cycle the merged list is
  // released still sees the new PMs. This also keeps the adder out of the
  // path to pm_o.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frozen_valid_q <= 1'b0;
    end else begin
      frozen_valid_q <= frozen_valid_i && !cand_start_i;
    end
  end

  // The update flag selects as many bits as the release flag, so the outputs
  // take their own copies of it, as above
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frozen_out_q    <= 1'b0;
      frozen_pm_now_q <= 1'b0;
      frozen_pm_q     <= 1'b0;
      frozen_offset_q <= 1'b0;
    end else begin
      frozen_out_q    <= frozen_valid_i && !cand_start_i;
      frozen_pm_now_q <= frozen_valid_i && !cand_start_i;
      frozen_pm_q     <= frozen_valid_i && !cand_start_i;
      frozen_offset_q <= frozen_valid_i && !cand_start_i;
    end
  end

  // The least sum is found by all-pairs comparison beside the adders, with
  // the active flags the positions will have, and its position is registered
  // with the sums. The release cycle then starts from registers on its way
  // to pm_o and offset_o. A node update adds up to 4,095 to a PM of up to
  // 4,095, and the sum of 8,190 still fits.
  always_comb begin
    for (int p = 0; p < LMAX; p++) begin
      frozen_sum_d[p] = pm_sum_t'(pm_d[p]) + pm_sum_t'(frozen_cost_i[p]);
    end
  end

  // frozen_ahead[p][j]: position p beats j, ties to the lower position
  always_comb begin
    for (int p = 0; p < LMAX; p++) begin
      for (int j = 0; j < LMAX; j++) begin
        if (j == p || !pos_active_d[j]) begin
          frozen_ahead[p][j] = 1'b1;
        end else if (j > p) begin
          frozen_ahead[p][j] = frozen_sum_d[p] <= frozen_sum_d[j];
        end else begin
          frozen_ahead[p][j] = frozen_sum_d[p] < frozen_sum_d[j];
        end
      end
      frozen_best_d[p] = pos_active_d[p] && (&frozen_ahead[p]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (frozen_valid_i) begin
      frozen_sum_q  <= frozen_sum_d;
      frozen_best_q <= frozen_best_d;
      frozen_info_q <= frozen_info_i;
    end
  end

  assign frozen_sum  = frozen_sum_q;
  assign frozen_best = frozen_best_q;

  always_comb begin
    logic [LOW_W:0] low_sum;
    low_sum = '0;
    for (int p = 0; p < LMAX; p++) begin
      logic [DIFF_W-1:0] diff;
      diff = '0;
      for (int b = 0; b < LMAX; b++) begin
        if (frozen_best[b]) begin
          diff = diff | (DIFF_W'(frozen_sum[p]) - DIFF_W'(frozen_sum[b]));
        end
      end
      frozen_pm[p]          = pos_active_q[p] ? sat_pm(diff) : '0;
      frozen_surv[p].active = pos_active_q[p];
      frozen_surv[p].source = pos_active_q[p] ? SLOT_W'(p) : '0;
      frozen_surv[p].hyp    = '0;
      if (frozen_best[p]) begin
        low_sum = low_sum | offset_low_sum(offset_low, frozen_sum[p]);
      end
    end
    frozen_offset = offset_carry(offset_high, offset_high_inc_q, low_sum);
  end

  // ==========================================================================
  // List state
  // ==========================================================================

  // Both kinds of update are released in the cycle they are computed, with
  // their PMs and offset. The registers carry the list to the next symbol.
  always_comb begin
    if (cand_start_i) begin
      pos_active_d = LMAX'(1);
    end else if (release_state_q) begin
      pos_active_d = merge_active;
    end else begin
      pos_active_d = pos_active_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_active_q <= LMAX'(1);
    end else begin
      pos_active_q <= pos_active_d;
    end
  end

  always_comb begin
    if (cand_start_i) begin
      pm_d     = '0;
      offset_d = '0;
    end else if (release_state_q) begin
      pm_d     = merge_pm;
      offset_d = merge_offset;
    end else if (frozen_valid_q) begin
      pm_d     = frozen_pm;
      offset_d = frozen_offset;
    end else begin
      pm_d     = pm_q;
      offset_d = offset_q;
    end
  end

  assign offset_low  = offset_q[LOW_W-1:0];
  assign offset_high = offset_q[OFFSET_W-1:LOW_W];

  always_ff @(posedge clk_i) begin
    pm_q              <= pm_d;
    offset_q          <= offset_d;
    offset_high_inc_q <= (HIGH_W + 1)'(offset_d[OFFSET_W-1:LOW_W]) + (HIGH_W + 1)'(1);
  end

  for (genvar i = 0; i < LMAX; i++) begin : g_pm_zero
    assign pm_zero[i] = pm_o[i] == '0;
  end

  assign pos_state_o  = pos_active_q;

  // PMs with the all-frozen update of this cycle, for a symbol of one bit or
  // a node decision ranked in the cycle after an all-frozen update, and for
  // the ranks of a wider symbol placed in it
  assign pm_now_o     = frozen_pm_now_q ? frozen_pm : pm_q;

  // Outputs, each selected by its own copy of the release flag
  assign surv_valid_o = release_valid_q || frozen_out_q;
  assign surv_o       = release_surv_q ? merge_surv : frozen_surv;
  assign surv_info_o  = release_info_q ? merge_info_i : frozen_info_q;
  assign pos_active_o = release_active_q ? merge_active : pos_active_q;

  always_comb begin
    if (release_pm_q) begin
      pm_o = merge_pm;
    end else if (frozen_pm_q) begin
      pm_o = frozen_pm;
    end else begin
      pm_o = pm_q;
    end
  end

  always_comb begin
    if (release_offset_q) begin
      offset_o = merge_offset;
    end else if (frozen_offset_q) begin
      offset_o = frozen_offset;
    end else begin
      offset_o = offset_q;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ELAB_ASSERT(g_key_width_check, KEY_W == $bits(lpn_key_t),
                   "cfy_lpn_norm: KEY_W does not match the key layout")

  `CFY_ASSERT_NEVER(a_both_updates, merge_valid_i && frozen_valid_q)
  `CFY_ASSERT(a_offset_high_inc, offset_high_inc_q == (HIGH_W + 1)'(offset_high) + (HIGH_W + 1)'(1))
  `CFY_ASSERT(a_merge_best_valid, merge_valid_i |-> !merge_key[0].invalid)
  `CFY_ASSERT(a_frozen_one_best, frozen_valid_q |-> $onehot(frozen_best))
  // Position 0 holds the best path after pruning; an all-frozen symbol keeps
  // positions in place, so its best PM of 0 can sit at any active position.
  `CFY_ASSERT(a_pm_zero, surv_valid_o && !surv_info_o.all_frozen |-> pm_o[0] == '0)
  `CFY_ASSERT(a_pm_zero_frozen, frozen_valid_q |-> (pos_active_q & pm_zero) != '0)
  `CFY_ASSERT(a_pos0_active, surv_valid_o |-> surv_o[0].active)
  `CFY_ASSERT_KNOWN(a_known_valid, surv_valid_o)
  `CFY_ASSERT(a_merge_valid_lists, merge_valid_i == (|list_valid_i))
  `CFY_ASSERT(a_release_state_copy, release_state_q == merge_valid_i)
  `CFY_ASSERT(a_offset_select_copy, offset_select_q == list_valid_i[LOG2_LMAX:1])
  `CFY_ASSERT(a_release_valid_copy, release_valid_q == merge_valid_i)
  `CFY_ASSERT(a_release_surv_copy, release_surv_q == merge_valid_i)
  `CFY_ASSERT(a_release_info_copy, release_info_q == merge_valid_i)
  `CFY_ASSERT(a_release_pm_copy, release_pm_q == merge_valid_i)
  `CFY_ASSERT(a_release_offset_copy, release_offset_q == merge_valid_i)
  `CFY_ASSERT(a_release_active_copy, release_active_q == merge_valid_i)
  `CFY_ASSERT(a_frozen_out_copy, frozen_out_q == frozen_valid_q)
  `CFY_ASSERT(a_frozen_pm_now_copy, frozen_pm_now_q == frozen_valid_q)
  `CFY_ASSERT(a_frozen_pm_copy, frozen_pm_q == frozen_valid_q)
  `CFY_ASSERT(a_frozen_offset_copy, frozen_offset_q == frozen_valid_q)

  for (genvar i = 1; i < LMAX; i++) begin : g_chk_order
    `CFY_ASSERT(a_merge_sorted,
                merge_valid_i && !merge_key[i].invalid |-> merge_key[i-1] < merge_key[i])
    `CFY_ASSERT(a_prefix, surv_valid_o && surv_o[i].active |-> surv_o[i-1].active)
    `CFY_ASSERT(
        a_pm_sorted,
        surv_valid_o && surv_o[i].active && !surv_info_o.all_frozen |-> pm_o[i-1] <= pm_o[i])
  end

  for (genvar i = 0; i < LMAX; i++) begin : g_chk_distinct
    `CFY_ASSERT(a_active_state, surv_valid_o |-> pos_active_o[i] == surv_o[i].active)
    `CFY_ASSERT(a_active_next,
                merge_valid_i && !cand_start_i |=> pos_active_q[i] == $past(surv_o[i].active))

    for (genvar j = i + 1; j < LMAX; j++) begin : g_pair
      `CFY_ASSERT(a_distinct,
                  surv_valid_o && surv_o[i].active && surv_o[j].active
                  |-> {surv_o[i].source, surv_o[i].hyp} != {surv_o[j].source, surv_o[j].hyp})
    end
  end

endmodule
