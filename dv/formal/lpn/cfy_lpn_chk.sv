// ============================================================================
// cfy_lpn_chk.sv : pruning rule checker of cfy_lpn
// ============================================================================

`include "cfy_fv.svh"

module cfy_lpn_chk
  import cfy_pkg::*;
#(
    parameter int unsigned POS = LMAX,
    parameter int unsigned HYP = HYP_MAX
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  cand_start_i,
    input logic      [L_LOG2_W-1:0]              l_log2_i,
    input logic      [M_LOG2_W-1:0]              m_log2_i,
    input logic      [     Q_W-1:0]              q_i,
    input logic                                  scr_valid_i,
    input cost_t     [    LMAX-1:0][HYP_MAX-1:0] scr_cost_i,
    input logic      [    LMAX-1:0][HYP_MAX-1:0] scr_hyp_valid_i,
    input logic                                  scr_all_frozen_i,
    input logic                                  node_valid_i,
    input logic                                  node_all_frozen_i,
    input cost_t     [    LMAX-1:0][        1:0] node_cost_i,
    input pm_t       [    LMAX-1:0]              node_upd_cost_i,
    input logic      [    LMAX-1:0]              pos_active_o,
    input logic                                  surv_valid_o,
    input survivor_t [    LMAX-1:0]              surv_o,
    input pm_t       [    LMAX-1:0]              pm_o,
    input logic      [OFFSET_W-1:0]              offset_o
);

  localparam int unsigned CAND = POS * HYP;
  localparam int unsigned RANK_W = $clog2(CAND + 1);
  localparam int unsigned OFFSET_SUM_W = OFFSET_W + 1;

  typedef logic [RANK_W-1:0] rank_t;

  typedef struct packed {
    rank_t                      size;
    rank_t                      kept;
    rank_t                      valid;
    logic                       exact;
    logic [CAND-1:0]            hyp_valid;
    logic [POS-1:0][SLOT_W-1:0] source;
    logic [POS-1:0][HYP_W-1:0]  hyp;
    logic [POS-1:0][SLOT_W-1:0] best_source;
    logic [POS-1:0][HYP_W-1:0]  best_hyp;
    pm_sum_t [POS-1:0]          least;
  } expect_t;

  // ==========================================================================
  // Reference ranking
  // ==========================================================================

  function automatic logic ahead(input pm_sum_t sum_a, input int a, input pm_sum_t sum_b,
                                 input int b);
    return (sum_a < sum_b) || (sum_a == sum_b && a < b);
  endfunction

  // Candidate c is position c / HYP, hypothesis c % HYP, so index order is
  // (position, hypothesis) and every tie is broken by it.
  function automatic expect_t rank_symbol(
      input logic [L_LOG2_W-1:0] l_log2, input logic [M_LOG2_W-1:0] m_log2, input logic [Q_W-1:0] q,
      input cost_t [LMAX-1:0][HYP_MAX-1:0] cost, input logic [LMAX-1:0][HYP_MAX-1:0] hyp_valid,
      input logic [LMAX-1:0] active, input pm_t [LMAX-1:0] pm);
    expect_t                result;
    logic        [CAND-1:0] valid;
    logic        [CAND-1:0] kept;
    pm_sum_t     [CAND-1:0] sum;
    rank_t                  own;
    rank_t                  rank_all;
    rank_t                  rank_kept;
    int unsigned            list_size;
    int unsigned            hyp_count;

    list_size = 1 << l_log2;
    hyp_count = 1 << (1 << m_log2);
    result    = '0;
    for (int c = 0; c < CAND; c++) begin
      valid[c] = hyp_valid[c/HYP][c%HYP] && active[c/HYP] && (c / HYP < list_size) &&
          (c % HYP < hyp_count);
      sum[c] = pm_sum_t'(pm[c/HYP]) + pm_sum_t'(cost[c/HYP][c%HYP]);
    end

    // Stage one within a position on (cost, h)
    for (int c = 0; c < CAND; c++) begin
      own = '0;
      for (int d = (c / HYP) * HYP; d < (c / HYP + 1) * HYP; d++) begin
        if (valid[d] && ahead(
                pm_sum_t'(cost[d/HYP][d%HYP]), d, pm_sum_t'(cost[c/HYP][c%HYP]), c
            )) begin
          own = own + rank_t'(1);
        end
      end
      kept[c] = valid[c] && (32'(own) < 32'(q));
    end

    // Stage two over the list on (sum, p, h)
    for (int c = 0; c < CAND; c++) begin
      rank_all  = '0;
      rank_kept = '0;
      for (int d = 0; d < CAND; d++) begin
        if (valid[d] && ahead(sum[d], d, sum[c], c)) rank_all = rank_all + rank_t'(1);
        if (kept[d] && ahead(sum[d], d, sum[c], c)) rank_kept = rank_kept + rank_t'(1);
      end
      result.valid = result.valid + rank_t'(valid[c]);
      result.kept  = result.kept + rank_t'(kept[c]);
      for (int i = 0; i < POS; i++) begin
        if (kept[c] && rank_kept == rank_t'(i)) begin
          result.source[i] = SLOT_W'(c / HYP);
          result.hyp[i]    = HYP_W'(c % HYP);
          result.least[i]  = sum[c];
        end
        if (valid[c] && rank_all == rank_t'(i)) begin
          result.best_source[i] = SLOT_W'(c / HYP);
          result.best_hyp[i]    = HYP_W'(c % HYP);
        end
      end
    end

    result.size      = rank_t'(list_size);
    result.exact     = 32'(q) >= list_size;
    result.hyp_valid = valid;
    return result;
  endfunction

  // ==========================================================================
  // Input in flight
  // ==========================================================================

  // A node decision is ranked as a symbol of one bit whose two hypotheses
  // are valid on every active position, whatever the symbol size.
  logic                              symbol_in;
  logic                              decision_in;
  logic                              frozen_in;
  logic  [M_LOG2_W-1:0]              in_m_log2;
  cost_t [    LMAX-1:0][HYP_MAX-1:0] in_cost;
  logic  [    LMAX-1:0][HYP_MAX-1:0] in_hyp_valid;

  assign symbol_in   = scr_valid_i && !scr_all_frozen_i;
  assign decision_in = node_valid_i && !node_all_frozen_i;
  assign frozen_in   = (scr_valid_i && scr_all_frozen_i) || (node_valid_i && node_all_frozen_i);

  always_comb begin
    in_m_log2    = m_log2_i;
    in_cost      = scr_cost_i;
    in_hyp_valid = scr_hyp_valid_i;
    if (decision_in) begin
      in_m_log2    = '0;
      in_cost      = '0;
      in_hyp_valid = '0;
      for (int p = 0; p < LMAX; p++) begin
        in_cost[p][1:0]      = node_cost_i[p];
        in_hyp_valid[p][1:0] = 2'b11;
      end
    end
  end

  expect_t                expect_q;
  logic    [OFFSET_W-1:0] offset_q;
  logic                   pending_q;
  logic                   node_q;
  logic                   frozen_q;
  logic                   after_frozen_q;
  logic                   released;
  logic                   late_q;
  logic                   check;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frozen_q       <= 1'b0;
      after_frozen_q <= 1'b0;
      late_q         <= 1'b0;
    end else begin
      frozen_q <= frozen_in;
      if (symbol_in || decision_in) begin
        after_frozen_q <= frozen_q;
        late_q         <= released;
      end
    end
  end

  assign released = surv_valid_o && pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (cand_start_i) begin
      pending_q <= 1'b0;
    end else if (symbol_in || decision_in) begin
      pending_q <= 1'b1;
    end else if (surv_valid_o) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (symbol_in || decision_in) begin
      expect_q <= rank_symbol(l_log2_i, in_m_log2, q_i, in_cost, in_hyp_valid, pos_active_o, pm_o);
      offset_q <= offset_o;
      node_q   <= decision_in;
    end
  end

  assign check = surv_valid_o && pending_q;

  // Reachability
  `CFY_FV_COVER(c_two_survivors, check && surv_o[1].active)
  `CFY_FV_COVER(c_after_frozen, check && after_frozen_q && surv_o[1].active)
  `CFY_FV_COVER(c_node_decision, check && node_q && surv_o[1].active)
  `CFY_FV_COVER(c_node_late, check && node_q && late_q && surv_o[1].active)

  // ==========================================================================
  // All-frozen update in flight
  // ==========================================================================

  // Every active position keeps its place, with a sum of up to 8,190
  logic    [         POS-1:0] frozen_active_q;
  pm_sum_t [         POS-1:0] frozen_sum_q;
  logic    [    OFFSET_W-1:0] frozen_offset_q;
  pm_sum_t                    frozen_least;
  logic    [OFFSET_SUM_W-1:0] frozen_total;

  always_ff @(posedge clk_i) begin
    if (frozen_in) begin
      for (int p = 0; p < POS; p++) begin
        frozen_active_q[p] <= pos_active_o[p];
        frozen_sum_q[p] <= pm_sum_t'(pm_o[p]) +
            (node_valid_i ? pm_sum_t'(node_upd_cost_i[p]) : pm_sum_t'(scr_cost_i[p][0]));
      end
      frozen_offset_q <= offset_o;
    end
  end

  always_comb begin
    frozen_least = '1;
    for (int p = 0; p < POS; p++) begin
      if (frozen_active_q[p] && frozen_sum_q[p] < frozen_least) frozen_least = frozen_sum_q[p];
    end
    frozen_total = OFFSET_SUM_W'(frozen_offset_q) + OFFSET_SUM_W'(frozen_least);
  end

  `CFY_FV_COVER(c_frozen_wide_sum, frozen_q && frozen_sum_q[1] > pm_sum_t'(8000))

  // ==========================================================================
  // Properties
  // ==========================================================================

  `CFY_FV_ASSERT(a_frozen_release, !frozen_q || surv_valid_o)
  `CFY_FV_ASSERT(
      a_frozen_offset,
      !frozen_q || offset_o == ((frozen_total > OFFSET_SUM_W'(OFFSET_MAX)) ? OFFSET_W'(OFFSET_MAX) : OFFSET_W'(frozen_total)))

  for (genvar i = 0; i < POS; i++) begin : g_frozen
    pm_sum_t diff;

    assign diff = frozen_sum_q[i] - frozen_least;

    `CFY_FV_ASSERT(a_frozen_place,
                   !frozen_q || (surv_o[i].active == frozen_active_q[i] &&
                                 (!frozen_active_q[i] ||
                                  (surv_o[i].source == SLOT_W'(i) && surv_o[i].hyp == '0))))
    `CFY_FV_ASSERT(a_frozen_pm,
                   !frozen_q || !frozen_active_q[i] ||
                       pm_o[i] == ((diff > pm_sum_t'(PM_MAX)) ? pm_t'(PM_MAX) : pm_t'(diff)))
  end

  for (genvar i = 0; i < POS; i++) begin : g_pos
    logic active;

    assign active = i < expect_q.size && expect_q.kept > rank_t'(i);

    // the two-stage rule, with valid and distinct survivors
    `CFY_FV_ASSERT(a_active, !check || surv_o[i].active == active)
    `CFY_FV_ASSERT(a_source,
                   !check || !active ||
                             (surv_o[i].source == expect_q.source[i] &&
                              surv_o[i].hyp == expect_q.hyp[i]))
    `CFY_FV_ASSERT(
        a_range,
        !check || !surv_o[i].active || (32'(surv_o[i].source) < POS && 32'(surv_o[i].hyp) < HYP))
    `CFY_FV_ASSERT(a_valid,
                   !check || !surv_o[i].active || 32'(surv_o[i].source) >= POS ||
                            32'(surv_o[i].hyp) >= HYP ||
                            expect_q.hyp_valid[32'(surv_o[i].source) * HYP + 32'(surv_o[i].hyp)])
    for (genvar j = 0; j < i; j++) begin : g_distinct
      `CFY_FV_ASSERT(a_distinct,
                     !check || !surv_o[i].active || !surv_o[j].active ||
                                 {surv_o[i].source, surv_o[i].hyp} !=
                                 {surv_o[j].source, surv_o[j].hyp})
    end

    // the exact L best when q >= L
    `CFY_FV_ASSERT(a_exact_active,
                   !check || !expect_q.exact || i >= expect_q.size ||
                                   surv_o[i].active == (expect_q.valid > rank_t'(i)))
    `CFY_FV_ASSERT(a_exact,
                   !check || !expect_q.exact || !active ||
                            (surv_o[i].source == expect_q.best_source[i] &&
                             surv_o[i].hyp == expect_q.best_hyp[i]))

    // normalization
    if (i == 0) begin : g_best
      `CFY_FV_ASSERT(a_pm_best, !check || pm_o[0] == '0)
    end else begin : g_rest
      pm_sum_t diff;

      assign diff = expect_q.least[i] - expect_q.least[0];

      `CFY_FV_ASSERT(a_pm,
                     !check || !active ||
                           pm_o[i] == ((diff > pm_sum_t'(PM_MAX)) ? pm_t'(PM_MAX) : pm_t'(diff)))
    end
  end

  for (genvar i = POS; i < LMAX; i++) begin : g_unused_pos
    `CFY_FV_ASSERT(a_inactive, !check || !surv_o[i].active)
  end

  `CFY_FV_ASSERT(
      a_offset,
      !check || offset_o == ((OFFSET_SUM_W'(offset_q) + OFFSET_SUM_W'(expect_q.least[0]) > OFFSET_SUM_W'(OFFSET_MAX)) ? OFFSET_W'(OFFSET_MAX) : OFFSET_W'(offset_q + OFFSET_W'(expect_q.least[0]))))

endmodule
