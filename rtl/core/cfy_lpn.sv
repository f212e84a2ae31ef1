// ============================================================================
// cfy_lpn.sv : list pruning network and path-metric update
// ============================================================================

`include "cfy_assert.svh"

module cfy_lpn
  import cfy_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  cand_start_i,
    // Only the list size, symbol size and q of the configuration are used
    // verilator lint_off UNUSEDSIGNAL
    input  core_cfg_t                             cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                  scr_valid_i,
    input  cost_t     [    LMAX-1:0][HYP_MAX-1:0] scr_cost_i,
    input  logic      [    LMAX-1:0][HYP_MAX-1:0] scr_hyp_valid_i,
    input  sym_info_t                             scr_info_i,
    input  logic                                  node_valid_i,
    input  sym_info_t                             node_info_i,
    input  pm_t       [    LMAX-1:0]              node_upd_cost_i,
    input  cost_t     [    LMAX-1:0][        1:0] node_cost_i,
    output logic      [    LMAX-1:0]              pos_active_o,
    output logic                                  surv_valid_o,
    output survivor_t [    LMAX-1:0]              surv_o,
    output sym_info_t                             surv_info_o,
    output pm_t       [    LMAX-1:0]              pm_o,
    output logic      [OFFSET_W-1:0]              offset_o
);

  localparam int unsigned KEY_W = 1 + PM_SUM_W + SLOT_W + HYP_W;

  typedef logic [KEY_W-1:0] key_t;

  logic                                 symbol_valid;
  logic                                 node_update;
  logic                                 node_decision;
  logic                                 info_valid;
  logic                                 frozen_valid;
  sym_info_t                            in_info;
  sym_info_t                            frozen_info;
  logic      [HYP_MAX-1:0]              hyp_in_range;
  logic      [   LMAX-1:0][HYP_MAX-1:0] hyp_valid;
  logic      [   LMAX-1:0]              pos_active;
  pm_t       [   LMAX-1:0]              pm_now;
  logic      [   LMAX-1:0]              pos_state;
  pm_t       [   LMAX-1:0]              frozen_cost;
  sym_info_t                            info_q;
  logic                                 busy_q;

  logic      [   LMAX-1:0]              rank_valid;
  logic      [   LMAX-1:0]              rank_valid_next;
  key_t      [   LMAX-1:0][   LMAX-1:0] rank_keys;
  logic                                 ranked;

  logic      [LOG2_LMAX:0]              list_valid;
  logic      [LOG2_LMAX:0]              list_valid_next;
  key_t      [LOG2_LMAX:0][   LMAX-1:0] list_keys;

  logic                                 merge_valid;
  key_t      [   LMAX-1:0]              merge_keys;
  key_t      [LOG2_LMAX:0]              list_best;

  logic                                 release_busy_q;
  logic      [   LMAX-1:0][LOG2_LMAX:1] key_select_q;

  // ==========================================================================
  // Inputs
  // ==========================================================================

  assign symbol_valid  = scr_valid_i && !scr_info_i.all_frozen;
  assign node_update   = node_valid_i && node_info_i.all_frozen;
  assign node_decision = node_valid_i && !node_info_i.all_frozen;
  assign info_valid    = symbol_valid || node_decision;
  assign frozen_valid  = (scr_valid_i && scr_info_i.all_frozen) || node_update;
  assign in_info       = node_decision ? node_info_i : scr_info_i;
  assign frozen_info   = node_update ? node_info_i : scr_info_i;

  // A node update may come with the costs of a wider symbol, ahead of it in
  // decoding order. The update is released in the next cycle, where the
  // symbol's ranks are placed with the updated PMs.

  // The list size, the symbol size and q arrive late from cfy_seq, so what
  // the network takes from them is registered at candidate start.
  logic [L_LOG2_W-1:0] list_log2_q;
  logic [     Q_W-1:0] q_q;
  logic                bit_symbol_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_log2_q  <= '0;
      q_q          <= Q_W'(1);
      bit_symbol_q <= 1'b0;
      hyp_in_range <= HYP_MAX'(3);
    end else if (cand_start_i) begin
      list_log2_q  <= cfg_i.l_log2;
      q_q          <= cfg_i.q;
      bit_symbol_q <= (cfg_i.m_log2 == '0);
      for (int h = 0; h < HYP_MAX; h++) begin
        case (cfg_i.m_log2)
          2'd0:    hyp_in_range[h] <= h < 2;
          2'd1:    hyp_in_range[h] <= h < 4;
          default: hyp_in_range[h] <= 1'b1;
        endcase
      end
    end
  end

  // Hypotheses beyond 2^M never reach the network. Inactive positions are
  // dropped in the rank stage, from the list state register.
  always_comb begin
    for (int p = 0; p < LMAX; p++) begin
      hyp_valid[p]   = scr_hyp_valid_i[p] & hyp_in_range;
      frozen_cost[p] = node_valid_i ? node_upd_cost_i[p] : pm_t'(scr_cost_i[p][0]);
    end
  end

  // Only one symbol with an information bit or node decision is in flight.
  // The next input may arrive in the cycle its list is released.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (cand_start_i) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= info_valid || (busy_q && !release_busy_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (info_valid) begin
      info_q <= in_info;
    end
  end

  // At M = 1 a symbol is ranked in the cycle of its costs, except when it
  // arrives in the release cycle of the one before, whose PMs are not yet
  // registered. The decode core never sends it that early.
  logic bit_fast;

  assign bit_fast = bit_symbol_q && !busy_q;

  // ==========================================================================
  // One-bit decisions of fast nodes
  // ==========================================================================

  // A decision is ranked in the cycle of its costs at every symbol size. One
  // that arrives in the release cycle of the input before is held for a
  // cycle and ranked from the registered PMs, so it takes the latency of a
  // wider symbol instead of going through the slow ranking.
  logic                  node_late;
  logic                  node_hold_q;
  cost_t [LMAX-1:0][1:0] node_hold_cost_q;
  logic                  node_rank_valid;
  cost_t [LMAX-1:0][1:0] node_rank_cost;

  assign node_late = node_decision && busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_hold_q <= 1'b0;
    end else begin
      node_hold_q <= node_late && !cand_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (node_late) begin
      node_hold_cost_q <= node_cost_i;
    end
  end

  assign node_rank_valid = (node_decision && !busy_q) || node_hold_q;
  assign node_rank_cost  = node_hold_q ? node_hold_cost_q : node_cost_i;

  // ==========================================================================
  // First stage: rank within each position
  // ==========================================================================

  for (genvar p = 0; p < LMAX; p++) begin : g_rank
    cfy_lpn_rank #(
        .POSITION(p),
        .KEY_W   (KEY_W)
    ) u_rank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (cand_start_i),
        .valid_i     (symbol_valid),
        .cost_i      (scr_cost_i[p]),
        .hyp_valid_i (hyp_valid[p]),
        .q_i         (q_q),
        .bit_symbol_i(bit_fast),
        .pm_now_i    (pm_now[p]),
        .node_valid_i(node_rank_valid),
        .node_cost_i (node_rank_cost[p]),
        .active_i    (pos_state[p]),
        .valid_o     (rank_valid[p]),
        .valid_next_o(rank_valid_next[p]),
        .keys_o      (rank_keys[p])
    );
  end

  assign ranked = &rank_valid;

  // ==========================================================================
  // Second stage: one merge tree per list size
  // ==========================================================================

  // A list of 2^n keys is merged in n levels of n + 1 layers each, with a
  // register after every second layer of the tree. A level that would end
  // on an odd layer leaves its adjacent-pair layer to the half-cleaner of
  // the next level, so L = 4 takes three cycles instead of four.
  for (genvar n = 1; n <= LOG2_LMAX; n++) begin : g_list
    localparam int unsigned WIDTH = 1 << n;
    localparam int unsigned LAYERS = n + 1;

    // Heap order: node 1 is the root and node WIDTH + p is position p
    logic [2*WIDTH-1:1]            node_valid;
    key_t [2*WIDTH-1:1][WIDTH-1:0] node_keys;
    // Only the root's next valid is used
    // verilator lint_off UNUSEDSIGNAL
    logic [  WIDTH-1:1]            node_valid_next;
    // verilator lint_on UNUSEDSIGNAL

    for (genvar p = 0; p < WIDTH; p++) begin : g_leaf
      assign node_valid[WIDTH+p] = ranked && (list_log2_q == L_LOG2_W'(n));
      assign node_keys[WIDTH+p]  = rank_keys[p][WIDTH-1:0];
    end

    for (genvar level = 1; level <= n; level++) begin : g_level
      localparam bit PAIRS_IN = ((level - 1) * LAYERS) % 2 == 1;
      localparam bit PAIRS_OUT = (level * LAYERS) % 2 == 1;
      localparam int unsigned MERGE_LAYERS = LAYERS - 32'(PAIRS_OUT);
      localparam int unsigned REG_MASK = (PAIRS_IN ? 32'h5555_5555 : 32'haaaa_aaaa)
                                         & ((32'd1 << MERGE_LAYERS) - 1);

      for (genvar u = 0; u < (WIDTH >> level); u++) begin : g_merge
        localparam int unsigned NODE = (WIDTH >> level) + u;

        cfy_lpn_merge #(
            .WIDTH    (WIDTH),
            .KEY_W    (KEY_W),
            .REG_MASK (REG_MASK),
            .PAIRS_IN (PAIRS_IN),
            .PAIRS_OUT(PAIRS_OUT)
        ) u_merge (
            .clk_i       (clk_i),
            .rst_ni      (rst_ni),
            .flush_i     (cand_start_i),
            .valid_i     (node_valid[2*NODE] && node_valid[2*NODE+1]),
            .a_i         (node_keys[2*NODE]),
            .b_i         (node_keys[2*NODE+1]),
            .valid_o     (node_valid[NODE]),
            .valid_next_o(node_valid_next[NODE]),
            .keys_o      (node_keys[NODE])
        );
      end
    end

    assign list_valid[n]      = node_valid[1];
    assign list_valid_next[n] = node_valid_next[1];

    always_comb begin
      list_keys[n]            = '1;
      list_keys[n][WIDTH-1:0] = node_keys[1];
    end
  end

  // L = 1 takes the best key of position 0 as it is. The list size only
  // changes at candidate start, which also clears the rank valids.
  assign list_valid[0]      = ranked && (list_log2_q == '0);
  assign list_valid_next[0] = (&rank_valid_next) && (list_log2_q == '0);

  always_comb begin
    list_keys[0]    = '1;
    list_keys[0][0] = rank_keys[0][0];
  end

  // ==========================================================================
  // Merged list
  // ==========================================================================

  assign merge_valid = |list_valid;

  // The list valids select every key of the merged list, so each position
  // takes its own registered copy of them, and the busy flag one of the
  // release flag. The copies are loaded from the next value of the valids.
  // keep stops synthesis from merging them back into one flop.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_busy_q <= 1'b0;
      key_select_q   <= '0;
    end else begin
      release_busy_q <= |list_valid_next;
      for (int i = 0; i < LMAX; i++) begin
        key_select_q[i] <= list_valid_next[LOG2_LMAX:1];
      end
    end
  end

  // At most one list size is valid in a cycle
  always_comb begin
    for (int i = 0; i < LMAX; i++) begin
      merge_keys[i] = list_keys[0][i];
      for (int n = 1; n <= LOG2_LMAX; n++) begin
        if (key_select_q[i][n]) begin
          merge_keys[i] = list_keys[n][i];
        end
      end
    end
  end

  for (genvar n = 0; n <= LOG2_LMAX; n++) begin : g_best
    assign list_best[n] = list_keys[n][0];
  end

  // ==========================================================================
  // Normalization and list state
  // ==========================================================================

  cfy_lpn_norm #(
      .KEY_W(KEY_W)
  ) u_norm (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cand_start_i     (cand_start_i),
      .l_log2_i         (cfg_i.l_log2),
      .merge_valid_i    (merge_valid),
      .merge_keys_i     (merge_keys),
      .merge_info_i     (info_q),
      .list_valid_i     (list_valid),
      .list_valid_next_i(list_valid_next),
      .list_best_i      (list_best),
      .frozen_valid_i   (frozen_valid),
      .frozen_cost_i    (frozen_cost),
      .frozen_info_i    (frozen_info),
      .surv_valid_o     (surv_valid_o),
      .surv_o           (surv_o),
      .surv_info_o      (surv_info_o),
      .pm_o             (pm_o),
      .pm_now_o         (pm_now),
      .offset_o         (offset_o),
      .pos_active_o     (pos_active),
      .pos_state_o      (pos_state)
  );

  assign pos_active_o = pos_active;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ASSERT_NEVER(a_input_while_busy, (scr_valid_i || node_valid_i) && busy_q && !merge_valid)
  `CFY_ASSERT_NEVER(a_input_at_start, (scr_valid_i || node_valid_i) && cand_start_i)
  `CFY_ASSERT_NEVER(a_node_with_symbol, node_decision && scr_valid_i)
  `CFY_ASSERT_NEVER(a_update_with_frozen, node_update && scr_valid_i && scr_info_i.all_frozen)
  `CFY_ASSERT_NEVER(a_update_with_bit, node_update && symbol_valid && bit_symbol_q)
  `CFY_COVER(c_update_with_symbol, node_update && symbol_valid)
  `CFY_ASSERT(a_node_flag, node_valid_i |-> node_info_i.node)
  `CFY_ASSERT(a_cfg_q, scr_valid_i || node_valid_i |-> cfg_i.q >= Q_W'(1) && cfg_i.q <= Q_W'(QMAX))
  `CFY_ASSERT(a_cfg_m, scr_valid_i || node_valid_i |-> cfg_i.m_log2 <= 2'd2)
  `CFY_ASSERT(a_one_network, $onehot0(list_valid))
  `CFY_ASSERT_NEVER(a_bit_at_merge, (symbol_valid && bit_fast || node_rank_valid) && merge_valid)
  `CFY_ASSERT_NEVER(a_node_hold_input, node_hold_q && (scr_valid_i || node_valid_i))
  `CFY_ASSERT(a_rank_state, symbol_valid |=> pos_state == $past(pos_active))
  `CFY_ASSERT_KNOWN(a_known_surv_valid, surv_valid_o)
  `CFY_ASSERT_KNOWN(a_known_pos_active, pos_active_o)
  `CFY_ASSERT(a_release_busy_copy, release_busy_q == merge_valid)

  for (genvar i = 0; i < LMAX; i++) begin : g_chk_select
    `CFY_ASSERT(a_key_select_copy, key_select_q[i] == list_valid[LOG2_LMAX:1])
  end

  if (LOG2_LMAX < 3) begin : g_chk_list
    `CFY_ASSERT(a_cfg_l, scr_valid_i || node_valid_i |-> cfg_i.l_log2 <= L_LOG2_W'(LOG2_LMAX))
  end

  for (genvar p = 0; p < LMAX; p++) begin : g_chk_frozen
    `CFY_ASSERT(a_frozen_valid_flag,
                scr_valid_i && scr_info_i.all_frozen && pos_active[p] |-> scr_hyp_valid_i[p][0])
  end

`ifdef CFY_ASSERT_ENABLED
  // Screening flags of the input in flight, for the survivor check only
  logic [LMAX-1:0][HYP_MAX-1:0] check_valid_q;

  always_ff @(posedge clk_i) begin
    if (info_valid) begin
      for (int p = 0; p < LMAX; p++) begin
        check_valid_q[p] <= node_decision ? HYP_MAX'({2{pos_active[p]}})
                                          : hyp_valid[p] & {HYP_MAX{pos_active[p]}};
      end
    end
  end

  for (genvar i = 0; i < LMAX; i++) begin : g_chk_source
    `CFY_ASSERT(a_survivor_valid,
                surv_valid_o && surv_o[i].active && !surv_info_o.all_frozen
                |-> check_valid_q[surv_o[i].source][surv_o[i].hyp])
  end
`endif

endmodule
