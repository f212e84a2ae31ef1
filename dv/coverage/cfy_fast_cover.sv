// ============================================================================
// cfy_fast_cover.sv : fast-node cover properties of the decode core
// ============================================================================

`include "cfy_assert.svh"

module cfy_fast_cover
  import cfy_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      cand_start_i,
    input core_cfg_t cfg_i,

    // node start and its first capture
    input logic                                      node_start_i,
    input node_class_e                               node_kind_i,
    input logic        [    LEVEL_W-1:0]             node_level_i,
    input logic        [NODE_SIZE_W-1:0]             node_size_log2_i,
    input logic        [      POS_W-1:0]             node_base_i,
    input logic                                      node_last_i,
    input logic        [ LANE_IDX_W-1:0]             cap_lane_lo_i,
    input logic        [LANE_LOG2_W-1:0]             cap_width_log2_i,
    input msg_t        [      LANES-1:0]             pu_out_i,
    input logic        [       LMAX-1:0][SLOT_W-1:0] slot_of_pos_i,
    input logic        [       LMAX-1:0]             pos_active_i,

    // node steps into cfy_lpn and the list after each
    input logic                          step_valid_i,
    input sym_info_t                     step_info_i,
    input cost_t     [    LMAX-1:0][1:0] step_cost_i,
    input pm_t       [    LMAX-1:0]      pm_i,
    input logic                          surv_valid_i,
    input sym_info_t                     surv_info_i,
    input logic      [OFFSET_W-1:0]      offset_i,

    // candidate end
    input logic                  early_term_i,
    input logic                  end_valid_i,
    input end_kind_e             end_kind_i,
    input logic                  abort_valid_i,
    input logic      [TAG_W-1:0] abort_tag_i
);

`ifdef CFY_ASSERT_ENABLED

  localparam int unsigned ENTRIES = 2 * LMAX;

  // Rate-1 and SPC nodes fit only from the least size of the fit table up
  // to W
  function automatic bit split_kinds_fit(input int unsigned l_log2, input int unsigned m_log2);
    int unsigned least;
    if (l_log2 < 2) begin
      least = 4 << m_log2;
    end else if (l_log2 == 2) begin
      least = (m_log2 == 0) ? 8 : (4 << m_log2);
    end else begin
      least = 8 << m_log2;
    end
    return least <= (LANES >> l_log2);
  endfunction

  // ==========================================================================
  // Size class
  // ==========================================================================

  // Nodes of N/4 and N/2 positions read the level-1 store, whose chunk is
  // at most one store row wide
  int unsigned lane_log2;
  int unsigned chunk_log2;
  int unsigned size_log2;
  logic        narrow_chunk;
  logic        one_chunk;
  logic        several_chunks;
  logic        narrow_lanes;

  assign lane_log2 = LANE_IDX_W - 32'(cfg_i.l_log2);
  assign chunk_log2 = (node_level_i <= LEVEL_W'(2) && lane_log2 > L1_LANE_LOG2) ? L1_LANE_LOG2
                                                                                 : lane_log2;
  assign size_log2 = 32'(node_size_log2_i);
  assign narrow_chunk = node_start_i && size_log2 < chunk_log2;
  assign one_chunk = node_start_i && size_log2 == chunk_log2;
  assign several_chunks = node_start_i && size_log2 > chunk_log2;
  assign narrow_lanes = node_start_i && size_log2 < lane_log2;

  // ==========================================================================
  // SPC parity at node start
  // ==========================================================================

  // The first capture of a node sits in the PU output register, each slot
  // in lanes lo to lo + 2^width of its own W lanes
  logic [LMAX-1:0] slot_parity;
  logic            parity_fix;

  always_comb begin
    slot_parity = '0;
    for (int j = 0; j < LANES; j++) begin
      int unsigned element;
      element = 32'(j) & ((32'd1 << lane_log2) - 32'd1);
      if (element >= 32'(cap_lane_lo_i) &&
          element < 32'(cap_lane_lo_i) + (32'd1 << cap_width_log2_i)) begin
        slot_parity[SLOT_W'(32'(j)>>lane_log2)] ^= pu_out_i[j][MSG_W-1];
      end
    end
    parity_fix = 1'b0;
    for (int p = 0; p < LMAX; p++) begin
      parity_fix |= pos_active_i[p] && slot_parity[slot_of_pos_i[p]];
    end
    parity_fix &= node_start_i && node_kind_i == NODE_SPC;
  end

  // ==========================================================================
  // Node steps
  // ==========================================================================

  node_class_e kind_q;
  logic        split_step;
  logic        split_growth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= NODE_MIXED;
    end else if (node_start_i) begin
      kind_q <= node_kind_i;
    end
  end

  assign split_step = step_valid_i && !step_info_i.all_frozen &&
                      (kind_q == NODE_RATE1 || kind_q == NODE_SPC);

  // Positions stay a prefix, so fewer than L are active when the last is not
  assign split_growth = split_step && !pos_active_i[(32'd1<<cfg_i.l_log2)-32'd1];

  // Entries of the second pruning stage, min(q, 2) for each active position
  logic    [ENTRIES-1:0] entry_valid;
  pm_sum_t [ENTRIES-1:0] entry_sum;
  logic                  split_tie;

  always_comb begin
    for (int p = 0; p < LMAX; p++) begin
      for (int v = 0; v < 2; v++) begin
        logic best;
        best = (step_cost_i[p][1] < step_cost_i[p][0]) == (v == 1);
        entry_valid[2*p+v] = pos_active_i[p] && (best || cfg_i.q >= Q_W'(2));
        entry_sum[2*p+v] = PM_SUM_W'(pm_i[p]) + PM_SUM_W'(step_cost_i[p][v]);
      end
    end
    split_tie = 1'b0;
    for (int a = 0; a < ENTRIES; a++) begin
      for (int b = a + 1; b < ENTRIES; b++) begin
        split_tie |= entry_valid[a] && entry_valid[b] && entry_sum[a] == entry_sum[b];
      end
    end
    split_tie &= split_step;
  end

  // ==========================================================================
  // Candidate end
  // ==========================================================================

  logic node_end;
  logic node_end_q;

  assign node_end = surv_valid_i && surv_info_i.node && surv_info_i.node_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_end_q <= 1'b0;
    end else if (cand_start_i) begin
      node_end_q <= 1'b0;
    end else begin
      node_end_q <= node_end;
    end
  end

  // ==========================================================================
  // Abort during splits
  // ==========================================================================

  // The splits of a rate-1 or SPC node are open from the cycle after its
  // first split leaves for cfy_lpn up to the survivors of its last split. A
  // short-path rate-0 update ahead of the node also carries node_end, and
  // its survivors may come after the first split has left, so only the
  // survivors of a split close the window.
  logic split_end;
  logic abort_seen;
  logic splits_open_q;
  logic stopped_q;
  logic abort_in_splits_q;

  assign split_end = node_end && !surv_info_i.all_frozen &&
                     (kind_q == NODE_RATE1 || kind_q == NODE_SPC);

  // cfy_seq takes the broadcast for its candidate by tag. Only the first
  // abort or early termination stops the candidate, so a repeated broadcast
  // after it is not counted.
  assign abort_seen = abort_valid_i && abort_tag_i == cfg_i.tag && !stopped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      splits_open_q     <= 1'b0;
      stopped_q         <= 1'b0;
      abort_in_splits_q <= 1'b0;
    end else if (cand_start_i) begin
      splits_open_q     <= 1'b0;
      stopped_q         <= 1'b0;
      abort_in_splits_q <= 1'b0;
    end else begin
      if (split_step) begin
        splits_open_q <= 1'b1;
      end else if (split_end) begin
        splits_open_q <= 1'b0;
      end
      if (abort_seen || early_term_i) begin
        stopped_q <= 1'b1;
      end
      if (abort_seen && splits_open_q && !split_end) begin
        abort_in_splits_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Threshold passed inside a node
  // ==========================================================================

  // cfy_crc compares the offset with T at symbols and node ends only. The
  // offset after every other node step is compared here as well, which is
  // the accumulated metric because normalization leaves the best PM at 0.
  logic step_over;
  logic over_inside_q;
  logic over_at_end_q;

  assign step_over = surv_valid_i && surv_info_i.node && !surv_info_i.node_end &&
                     cfg_i.et_threshold != '0 && offset_i > cfg_i.et_threshold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      over_inside_q <= 1'b0;
      over_at_end_q <= 1'b0;
    end else if (cand_start_i) begin
      over_inside_q <= 1'b0;
      over_at_end_q <= 1'b0;
    end else begin
      over_at_end_q <= node_end && over_inside_q;
      if (node_end) begin
        over_inside_q <= 1'b0;
      end else if (step_over) begin
        over_inside_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Cover properties
  // ==========================================================================

  // Kinds by list and symbol size (l = log2 L, m = log2 M)
  for (genvar l = 0; l <= LOG2_LMAX; l++) begin : g_list
    logic list_now;

    assign list_now = cfg_i.l_log2 == L_LOG2_W'(l);

    for (genvar m = 0; m <= LOG2_MMAX; m++) begin : g_sym
      logic start_now;

      assign start_now = node_start_i && list_now && cfg_i.m_log2 == M_LOG2_W'(m);

      `CFY_COVER(c_rate0, start_now && node_kind_i == NODE_RATE0)
      `CFY_COVER(c_rep, start_now && node_kind_i == NODE_REP)

      if (split_kinds_fit(l, m)) begin : g_fits
        `CFY_COVER(c_rate1, start_now && node_kind_i == NODE_RATE1)
        `CFY_COVER(c_spc, start_now && node_kind_i == NODE_SPC)
      end
    end

    `CFY_COVER(c_narrow_chunk, narrow_chunk && list_now)
    `CFY_COVER(c_narrow_lanes, narrow_lanes && list_now)
  end

  // Kinds by size class. Rate-1 and SPC nodes come in one chunk.
  `CFY_COVER(c_rate0_narrow, narrow_chunk && node_kind_i == NODE_RATE0)
  `CFY_COVER(c_rate0_chunk, one_chunk && node_kind_i == NODE_RATE0)
  `CFY_COVER(c_rate0_chunks, several_chunks && node_kind_i == NODE_RATE0)
  `CFY_COVER(c_rate1_narrow, narrow_chunk && node_kind_i == NODE_RATE1)
  `CFY_COVER(c_rate1_chunk, one_chunk && node_kind_i == NODE_RATE1)
  `CFY_COVER(c_rep_narrow, narrow_chunk && node_kind_i == NODE_REP)
  `CFY_COVER(c_rep_chunk, one_chunk && node_kind_i == NODE_REP)
  `CFY_COVER(c_rep_chunks, several_chunks && node_kind_i == NODE_REP)
  `CFY_COVER(c_spc_narrow, narrow_chunk && node_kind_i == NODE_SPC)
  `CFY_COVER(c_spc_chunk, one_chunk && node_kind_i == NODE_SPC)

  // Place in the tree
  `CFY_COVER(c_half, node_start_i && node_level_i == LEVEL_W'(1))
  `CFY_COVER(c_first, node_start_i && node_base_i == '0)
  `CFY_COVER(c_last, node_start_i && node_last_i)

  // Steps and candidate end
  `CFY_COVER(c_parity_fix, parity_fix)
  `CFY_COVER(c_split_growth, split_growth)
  `CFY_COVER(c_split_tie, split_tie)
  `CFY_COVER(c_early_term, early_term_i && node_end_q)
  `CFY_COVER(c_threshold_inside, early_term_i && over_at_end_q)
  `CFY_COVER(c_abort_splits, end_valid_i && end_kind_i == END_ABORTED && abort_in_splits_q)

  logic unused_inputs;

  assign unused_inputs = ^{cfg_i, step_info_i, surv_info_i};

`else

  logic unused_inputs;

  assign unused_inputs = ^{cand_start_i, cfg_i, node_start_i, node_kind_i, node_level_i,
                           node_size_log2_i, node_base_i, node_last_i, cap_lane_lo_i,
                           cap_width_log2_i, pu_out_i, slot_of_pos_i, pos_active_i, step_valid_i,
                           step_info_i, step_cost_i, pm_i, surv_valid_i, surv_info_i, offset_i,
                           early_term_i, end_valid_i, end_kind_i, abort_valid_i, abort_tag_i, clk_i,
                           rst_ni};

`endif

endmodule

bind cfy_top cfy_fast_cover u_fast_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cand_start_i    (cand_start),
    .cfg_i           (core_cfg),
    .node_start_i    (node_start),
    .node_kind_i     (node_kind),
    .node_level_i    (node_level),
    .node_size_log2_i(node_size_log2),
    .node_base_i     (node_base),
    .node_last_i     (node_last),
    .cap_lane_lo_i   (cap_lane_lo),
    .cap_width_log2_i(cap_width_log2),
    .pu_out_i        (pu_out),
    .slot_of_pos_i   (slot_of_pos),
    .pos_active_i    (pos_active),
    .step_valid_i    (node_step_valid),
    .step_info_i     (node_step_info),
    .step_cost_i     (node_step_cost),
    .pm_i            (pm),
    .surv_valid_i    (surv_valid),
    .surv_info_i     (surv_info),
    .offset_i        (offset),
    .early_term_i    (early_term),
    .end_valid_i     (end_valid),
    .end_kind_i      (end_kind),
    .abort_valid_i   (abort_valid),
    .abort_tag_i     (abort_tag)
);
