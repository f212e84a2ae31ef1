// ============================================================================
// cfy_llrin_route.sv : rate-recovery positions and lane issue
// ============================================================================

`include "cfy_assert.svh"

module cfy_llrin_route
  import cfy_pkg::*;
#(
    localparam int unsigned BANK_LANES = LLR_PER_BEAT,
    localparam int unsigned ROWS       = NMAX / BANK_LANES,
    localparam int unsigned ROW_W      = $clog2(ROWS),
    localparam int unsigned LANE_W     = $clog2(BANK_LANES),
    localparam int unsigned CB_W       = POS_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Candidate configuration, taken with each beat
    input logic          [N_LOG2_W-1:0] n_log2_i,
    input subblock_map_t                map_i,
    input logic                         bank_i,

    // Beat of received LLRs, LLR j at circular-buffer index k0 + j
    input  logic                   beat_valid_i,
    output logic                   beat_ready_o,
    input  logic [LLR_TDATA_W-1:0] beat_data_i,
    input  logic [ BANK_LANES-1:0] beat_keep_i,
    input  logic [       CB_W-1:0] beat_k0_i,

    // Accumulate requests by bank lane
    output logic [BANK_LANES-1:0]            acc_valid_o,
    output logic [BANK_LANES-1:0][ROW_W-1:0] acc_row_o,
    output llr_t [BANK_LANES-1:0]            acc_llr_o,
    output logic                             acc_bank_o,

    // Beats in flight by bank
    output logic [1:0] busy_o
);

  // ==========================================================================
  // Saturation and circular-buffer index
  // ==========================================================================

  llr_t [BANK_LANES-1:0]           sat_llr;
  logic [BANK_LANES-1:0][CB_W-1:0] index;

  always_comb begin
    for (int j = 0; j < BANK_LANES; j++) begin
      logic signed [LLR_IN_W-1:0] raw;
      raw = beat_data_i[j*LLR_IN_W+:LLR_IN_W];
      if (raw > LLR_IN_W'(LLR_MAX)) sat_llr[j] = llr_t'(LLR_MAX);
      else if (raw < -LLR_IN_W'(LLR_MAX)) sat_llr[j] = llr_t'(-LLR_MAX);
      else sat_llr[j] = llr_t'(raw);
      index[j] = beat_k0_i + CB_W'(j);
    end
  end

  // ==========================================================================
  // Stage 1: indices
  // ==========================================================================

  logic                            s1_valid_q;
  logic [BANK_LANES-1:0]           s1_keep_q;
  llr_t [BANK_LANES-1:0]           s1_llr_q;
  logic [BANK_LANES-1:0][CB_W-1:0] s1_index_q;
  logic [  N_LOG2_W-1:0]           s1_n_log2_q;
  subblock_map_t                   s1_map_q;
  logic                            s1_bank_q;
  logic                            s1_take;
  logic                            s2_load;

  assign beat_ready_o = !s1_valid_q || s2_load;
  assign s1_take      = beat_valid_i && beat_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (beat_ready_o) begin
      s1_valid_q <= beat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_take) begin
      s1_keep_q  <= beat_keep_i;
      s1_llr_q   <= sat_llr;
      s1_index_q  <= index;
      s1_n_log2_q <= n_log2_i;
      s1_map_q    <= map_i;
      s1_bank_q   <= bank_i;
    end
  end

  // ==========================================================================
  // Sub-block map
  // ==========================================================================

  logic [N_LOG2_W-1:0] block_shift;
  assign block_shift = s1_n_log2_q - N_LOG2_W'(LOG2_NMIN);

  logic [BANK_LANES-1:0][POS_W-1:0] position;

  always_comb begin
    for (int j = 0; j < BANK_LANES; j++) begin
      logic [SUBBLOCK_W-1:0] block;
      logic [     POS_W-1:0] within_mask;
      logic [     POS_W-1:0] base;
      block       = SUBBLOCK_W'(s1_index_q[j] >> block_shift);
      within_mask = (POS_W'(1) << block_shift) - 1'b1;
      base        = POS_W'(s1_map_q[block]) << block_shift;
      position[j] = base | (s1_index_q[j][POS_W-1:0] & within_mask);
    end
  end

  // ==========================================================================
  // Stage 2: lane issue
  // ==========================================================================

  // Every lane takes the oldest pending LLR that lands on it. From N = 512 up a
  // beat never holds two LLRs of one lane, so a beat issues in one cycle.
  logic [BANK_LANES-1:0]            s2_pend_q;
  llr_t [BANK_LANES-1:0]            s2_llr_q;
  logic [BANK_LANES-1:0][POS_W-1:0] s2_pos_q;
  logic                             s2_bank_q;
  logic                             s2_large_q;
  logic [BANK_LANES-1:0]            s2_issued;
  logic [BANK_LANES-1:0]            issue_valid;
  logic [BANK_LANES-1:0][ROW_W-1:0] issue_row;
  llr_t [BANK_LANES-1:0]            issue_llr;

  always_comb begin
    s2_issued   = '0;
    issue_valid = '0;
    issue_row   = '0;
    issue_llr   = '0;
    for (int lane = 0; lane < BANK_LANES; lane++) begin
      for (int j = BANK_LANES - 1; j >= 0; j--) begin
        if (s2_pend_q[j] && s2_pos_q[j][LANE_W-1:0] == LANE_W'(lane)) begin
          issue_valid[lane] = 1'b1;
          issue_row[lane]   = s2_pos_q[j][POS_W-1:LANE_W];
          issue_llr[lane]   = s2_llr_q[j];
        end
      end
    end
    for (int j = 0; j < BANK_LANES; j++) begin
      logic older;
      older = 1'b0;
      for (int i = 0; i < j; i++) begin
        older |= s2_pend_q[i] && (s2_pos_q[i][LANE_W-1:0] == s2_pos_q[j][LANE_W-1:0]);
      end
      s2_issued[j] = s2_pend_q[j] && !older;
    end
  end

  assign s2_load = s1_valid_q && ((s2_pend_q & ~s2_issued) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_pend_q <= '0;
    end else if (s2_load) begin
      s2_pend_q <= s1_keep_q;
    end else begin
      s2_pend_q <= s2_pend_q & ~s2_issued;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_load) begin
      s2_llr_q   <= s1_llr_q;
      s2_pos_q   <= position;
      s2_bank_q  <= s1_bank_q;
      s2_large_q <= s1_n_log2_q >= N_LOG2_W'(9);
    end
  end

  // ==========================================================================
  // Stage 3: accumulate requests
  // ==========================================================================

  logic [BANK_LANES-1:0]            s3_valid_q;
  logic [BANK_LANES-1:0][ROW_W-1:0] s3_row_q;
  llr_t [BANK_LANES-1:0]            s3_llr_q;
  logic                             s3_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= '0;
    end else begin
      s3_valid_q <= issue_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_row_q  <= issue_row;
    s3_llr_q  <= issue_llr;
    s3_bank_q <= s2_bank_q;
  end

  assign acc_valid_o = s3_valid_q;
  assign acc_row_o   = s3_row_q;
  assign acc_llr_o   = s3_llr_q;
  assign acc_bank_o  = s3_bank_q;

  for (genvar b = 0; b < 2; b++) begin : g_busy
    assign busy_o[b] = (s1_valid_q && s1_bank_q == 1'(b)) ||
                       ((|s2_pend_q) && s2_bank_q == 1'(b)) ||
                       ((|s3_valid_q) && s3_bank_q == 1'(b));
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ASSERT_NEVER(a_issue_mismatch, (|s2_issued) != (|issue_valid))
  `CFY_ASSERT(a_n_range,
              beat_valid_i |-> n_log2_i >= N_LOG2_W'(LOG2_NMIN) && n_log2_i <= N_LOG2_W'(LOG2_NMAX))
  `CFY_ASSERT(a_full_rate_large, s2_large_q |-> (s2_pend_q & ~s2_issued) == '0)
  `CFY_ASSERT_KNOWN(a_ctrl_known, {beat_ready_o, acc_valid_o, busy_o})
  `CFY_COVER(c_multi_cycle_beat, s1_valid_q && !s2_load)

endmodule
