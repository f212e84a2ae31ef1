// ============================================================================
// cfy_lpn_fv.sv : formal harness of cfy_lpn at 2^M = 4, L = 2
// ============================================================================

module cfy_lpn_fv
  import cfy_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 cand_start_i,
    input logic  [Q_W-1:0]      q_i,
    input logic                 scr_valid_i,
    input logic                 all_frozen_i,
    input cost_t [    1:0][3:0] cost_i,
    input logic  [    1:0][3:0] hyp_valid_i
);

  localparam int unsigned POS = 2;
  localparam int unsigned HYP = 4;
  localparam int unsigned CAND = POS * HYP;
  localparam int unsigned LATENCY = 4;
  localparam int unsigned OFFSET_SUM_W = OFFSET_W + 1;

  core_cfg_t                             cfg;
  cost_t     [    LMAX-1:0][HYP_MAX-1:0] scr_cost;
  logic      [    LMAX-1:0][HYP_MAX-1:0] scr_hyp_valid;
  sym_info_t                             scr_info;
  logic      [    LMAX-1:0]              pos_active;
  logic                                  surv_valid;
  survivor_t [    LMAX-1:0]              surv;
  sym_info_t                             surv_info;
  pm_t       [    LMAX-1:0]              pm;
  logic      [OFFSET_W-1:0]              offset;

  // Harness state starts from its initial values, the design from reset
  logic                                  first_q = 1'b1;
  logic      [     Q_W-1:0]              q_q = '0;
  logic      [         2:0]              busy_q = '0;
  logic                                  pending_q = 1'b0;

  cost_t     [     POS-1:0][    HYP-1:0] cap_cost_q;
  logic      [     POS-1:0][    HYP-1:0] cap_valid_q;
  pm_t       [     POS-1:0]              cap_pm_q;
  logic      [OFFSET_W-1:0]              cap_offset_q;
  logic      [     Q_W-1:0]              cap_q_q;

  // ==========================================================================
  // Design under proof
  // ==========================================================================

  always_comb begin
    cfg        = '0;
    cfg.l_log2 = 2'd1;
    cfg.m_log2 = 2'd1;
    cfg.q      = q_i;
  end

  always_comb begin
    scr_cost      = '0;
    scr_hyp_valid = '0;
    for (int p = 0; p < POS; p++) begin
      for (int h = 0; h < HYP; h++) begin
        scr_cost[p][h]      = cost_i[p][h];
        scr_hyp_valid[p][h] = hyp_valid_i[p][h];
      end
    end
    scr_info            = '0;
    scr_info.all_frozen = all_frozen_i;
    scr_info.frozen     = all_frozen_i ? 4'b0011 : 4'b0000;
  end

  cfy_lpn u_lpn (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cand_start_i   (cand_start_i),
      .cfg_i          (cfg),
      .scr_valid_i    (scr_valid_i),
      .scr_cost_i     (scr_cost),
      .scr_hyp_valid_i(scr_hyp_valid),
      .scr_info_i     (scr_info),
      .pos_active_o   (pos_active),
      .surv_valid_o   (surv_valid),
      .surv_o         (surv),
      .surv_info_o    (surv_info),
      .pm_o           (pm),
      .offset_o       (offset)
  );

  // ==========================================================================
  // Input contract
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    q_q     <= q_i;
    if (!rst_ni || cand_start_i) begin
      busy_q <= '0;
    end else if (scr_valid_i && !all_frozen_i) begin
      busy_q <= 3'(LATENCY - 1);
    end else if (busy_q != '0) begin
      busy_q <= busy_q - 3'd1;
    end
  end

  always_comb begin
    assume (rst_ni == !first_q);
    assume (q_i >= Q_W'(1) && q_i <= Q_W'(HYP));
    assume (first_q || q_i == q_q);
    assume (!(scr_valid_i && (busy_q != '0)));
    assume (!(scr_valid_i && cand_start_i));
    for (int p = 0; p < POS; p++) begin
      for (int h = 0; h < HYP; h++) begin
        assume (cost_i[p][h] <= cost_t'(508));
        if (!pos_active[p] || (all_frozen_i && h != 0)) begin
          assume (!hyp_valid_i[p][h]);
        end
      end
      // h = 0 sets no bit, so it is allowed at every active position
      if (pos_active[p]) begin
        assume (hyp_valid_i[p][0]);
      end
    end
  end

  // ==========================================================================
  // Reference: capture the symbol and rank its candidates
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (!rst_ni || cand_start_i) begin
      pending_q <= 1'b0;
    end else if (scr_valid_i && !all_frozen_i) begin
      pending_q <= 1'b1;
    end else if (surv_valid) begin
      pending_q <= 1'b0;
    end
    if (scr_valid_i && !all_frozen_i) begin
      cap_cost_q   <= cost_i;
      cap_valid_q  <= hyp_valid_i;
      cap_pm_q     <= pm[POS-1:0];
      cap_offset_q <= offset;
      cap_q_q      <= q_i;
    end
  end

  logic    [CAND-1:0]      valid;
  pm_sum_t [CAND-1:0]      sum;
  logic    [CAND-1:0]      kept;
  logic    [CAND-1:0][3:0] rank_all;
  logic    [CAND-1:0][3:0] rank_kept;
  logic    [     3:0]      valid_count;
  logic    [     3:0]      kept_count;
  pm_sum_t [ POS-1:0]      least;

  function automatic logic ahead(input pm_sum_t sum_a, input int a, input pm_sum_t sum_b,
                                 input int b);
    return (sum_a < sum_b) || (sum_a == sum_b && a < b);
  endfunction

  always_comb begin
    for (int c = 0; c < CAND; c++) begin
      valid[c] = cap_valid_q[c/HYP][c%HYP];
      sum[c]   = pm_sum_t'(cap_pm_q[c/HYP]) + pm_sum_t'(cap_cost_q[c/HYP][c%HYP]);
    end

    // First stage within a position on (cost, h)
    for (int c = 0; c < CAND; c++) begin
      logic [3:0] own_rank;
      own_rank = '0;
      for (int d = 0; d < CAND; d++) begin
        if (d / HYP == c / HYP && valid[d] && ahead(
                pm_sum_t'(cap_cost_q[d/HYP][d%HYP]), d, pm_sum_t'(cap_cost_q[c/HYP][c%HYP]), c
            )) begin
          own_rank = own_rank + 4'd1;
        end
      end
      kept[c] = valid[c] && (Q_W'(own_rank) < cap_q_q);
    end

    // Whole list on (sum, position, h); candidate index order is (p, h)
    valid_count = '0;
    kept_count  = '0;
    for (int c = 0; c < CAND; c++) begin
      rank_all[c]  = '0;
      rank_kept[c] = '0;
      for (int d = 0; d < CAND; d++) begin
        if (valid[d] && ahead(sum[d], d, sum[c], c)) rank_all[c] = rank_all[c] + 4'd1;
        if (kept[d] && ahead(sum[d], d, sum[c], c)) rank_kept[c] = rank_kept[c] + 4'd1;
      end
      valid_count = valid_count + 4'(valid[c]);
      kept_count  = kept_count + 4'(kept[c]);
    end

    // Sums of the first two survivors
    least = '0;
    for (int c = 0; c < CAND; c++) begin
      for (int i = 0; i < POS; i++) begin
        if (kept[c] && rank_kept[c] == 4'(i)) least[i] = sum[c];
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic check;
  assign check = surv_valid && pending_q && rst_ni;

  always_comb begin
    if (check) begin
      for (int i = 0; i < POS; i++) begin
        // Every survivor is valid when enough valid entries exist
        assert (surv[i].active == (kept_count > 4'(i)));
        if (surv[i].active) begin
          assert (cap_valid_q[surv[i].source[0]][surv[i].hyp[1:0]]);
          assert (surv[i].source < SLOT_W'(POS) && surv[i].hyp < HYP_W'(HYP));
        end
      end
      for (int i = POS; i < LMAX; i++) begin
        assert (!surv[i].active);
      end

      // Survivors are distinct
      if (surv[0].active && surv[1].active) begin
        assert ({surv[0].source, surv[0].hyp} != {surv[1].source, surv[1].hyp});
      end

      for (int c = 0; c < CAND; c++) begin
        // Two-stage rule for every q
        if (kept[c] && rank_kept[c] < 4'(POS)) begin
          assert (surv[rank_kept[c]].source == SLOT_W'(c / HYP));
          assert (surv[rank_kept[c]].hyp == HYP_W'(c % HYP));
        end
        // Exact L best of all hypotheses when q >= L
        if (cap_q_q >= Q_W'(POS) && valid[c] && rank_all[c] < 4'(POS)) begin
          assert (surv[rank_all[c]].source == SLOT_W'(c / HYP));
          assert (surv[rank_all[c]].hyp == HYP_W'(c % HYP));
        end
      end
      if (cap_q_q >= Q_W'(POS)) begin
        assert (surv[1].active == (valid_count > 4'd1));
      end

      // Normalization
      assert (pm[0] == '0);
      if (surv[1].active) begin
        assert (pm[1] == ((least[1] - least[0] > pm_sum_t'(PM_MAX)) ?
            pm_t'(PM_MAX) : pm_t'(least[1] - least[0])));
      end
      assert (offset == ((OFFSET_SUM_W'(cap_offset_q) + OFFSET_SUM_W'(least[0]) > OFFSET_SUM_W'(OFFSET_MAX)) ?
          OFFSET_W'(OFFSET_MAX) : OFFSET_W'(cap_offset_q + OFFSET_W'(least[0]))));
    end
  end

endmodule
