// ============================================================================
// cfy_pcms.sv : level-1 pre-computation from a completed bank
// ============================================================================

`include "cfy_assert.svh"

module cfy_pcms
  import cfy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                start_i,
    input  logic                start_bank_i,
    input  logic [N_LOG2_W-1:0] start_n_log2_i,
    output logic                done_o,

    output logic                             bank_rd_valid_o,
    output logic                             bank_rd_bank_o,
    output logic [     POS_W-5:0]            bank_rd_lo_row_o,
    output logic [     POS_W-5:0]            bank_rd_hi_row_o,
    input  logic [PCMS_PAIRS-1:0][LLR_W-1:0] bank_rd_lo_i,
    input  logic [PCMS_PAIRS-1:0][LLR_W-1:0] bank_rd_hi_i,

    output logic bank_release_o,
    output logic bank_release_id_o,

    output logic      l1_wr_valid_o,
    output l1_write_t l1_wr_o
);

  localparam int unsigned ROW_W = POS_W - 4;
  localparam int unsigned LOG2_PAIRS = $clog2(PCMS_PAIRS);

  // ==========================================================================
  // Row sequencer
  // ==========================================================================

  logic             active_q;
  logic             active_d;
  logic             bank_q;
  logic [ROW_W-1:0] row_q;
  logic [ROW_W-1:0] row_d;
  logic [ROW_W-1:0] hi_row_q;
  logic [ROW_W-1:0] hi_row_d;
  logic [ROW_W-1:0] last_row_q;
  logic             last_issue;

  // N/32 rows per half
  logic [ROW_W-1:0] start_half_rows;
  assign start_half_rows = ROW_W'(1) << (start_n_log2_i - N_LOG2_W'(LOG2_NMIN));

  assign last_issue = active_q && (row_q == last_row_q);

  always_comb begin
    active_d = active_q;
    row_d    = row_q;
    hi_row_d = hi_row_q;
    if (start_i) begin
      active_d = 1'b1;
      row_d    = '0;
      hi_row_d = start_half_rows;
    end else if (active_q) begin
      row_d    = row_q + 1'b1;
      hi_row_d = hi_row_q + 1'b1;
      if (last_issue) active_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      bank_q     <= 1'b0;
      row_q      <= '0;
      hi_row_q   <= '0;
      last_row_q <= '0;
    end else begin
      active_q <= active_d;
      row_q    <= row_d;
      hi_row_q <= hi_row_d;
      if (start_i) begin
        bank_q     <= start_bank_i;
        last_row_q <= start_half_rows - 1'b1;
      end
    end
  end

  assign bank_rd_valid_o  = active_q;
  assign bank_rd_bank_o   = bank_q;
  assign bank_rd_lo_row_o = row_q;
  assign bank_rd_hi_row_o = hi_row_q;

  // ==========================================================================
  // Read return
  // ==========================================================================

  // Channel LLRs return two cycles after the row request.
  logic             read_valid_q;
  logic             read_last_q;
  logic [ROW_W-2:0] read_row_q;
  logic             data_valid_q;
  logic             data_last_q;
  logic [ROW_W-2:0] data_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_last_q  <= 1'b0;
      read_row_q   <= '0;
      data_valid_q <= 1'b0;
      data_last_q  <= 1'b0;
      data_row_q   <= '0;
    end else begin
      read_valid_q <= active_q;
      read_last_q  <= last_issue;
      if (active_q) read_row_q <= row_q[ROW_W-2:0];
      data_valid_q <= read_valid_q;
      data_last_q  <= read_last_q;
      if (read_valid_q) data_row_q <= read_row_q;
    end
  end

  // ==========================================================================
  // Pair arithmetic
  // ==========================================================================

  l1_write_t l1_d;

  always_comb begin
    l1_d      = '0;
    l1_d.base = {data_row_q, LOG2_PAIRS'(0)};
    for (int p = 0; p < PCMS_PAIRS; p++) begin
      logic signed [L1_W-1:0] a;
      logic signed [L1_W-1:0] b;
      logic        [L1_W-1:0] mag_a;
      logic        [L1_W-1:0] mag_b;
      logic        [L1_W-1:0] mag_min;
      a          = L1_W'(signed'(bank_rd_lo_i[p]));
      b          = L1_W'(signed'(bank_rd_hi_i[p]));
      mag_a      = a[L1_W-1] ? -a : a;
      mag_b      = b[L1_W-1] ? -b : b;
      mag_min    = (mag_a < mag_b) ? mag_a : mag_b;
      l1_d.f[p]  = (a[L1_W-1] ^ b[L1_W-1]) ? -mag_min : mag_min;
      l1_d.g0[p] = b + a;
      l1_d.g1[p] = b - a;
    end
  end

  // ==========================================================================
  // Level-1 write and completion
  // ==========================================================================

  logic      l1_valid_q;
  logic      l1_last_q;
  logic      done_q;
  logic      release_id_q;
  l1_write_t l1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_valid_q   <= 1'b0;
      l1_last_q    <= 1'b0;
      done_q       <= 1'b0;
      release_id_q <= 1'b0;
    end else begin
      l1_valid_q <= data_valid_q;
      l1_last_q  <= data_valid_q && data_last_q;
      done_q     <= l1_valid_q && l1_last_q;
      if (l1_valid_q && l1_last_q) release_id_q <= bank_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_valid_q) l1_q <= l1_d;
  end

  assign l1_wr_valid_o     = l1_valid_q;
  assign l1_wr_o           = l1_q;
  assign done_o            = done_q;
  assign bank_release_o    = done_q;
  assign bank_release_id_o = release_id_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ASSERT_CLK(
      a_idle_in_reset, clk_i, 1'b1,
      !rst_ni ##1 !rst_ni |-> !bank_rd_valid_o && !l1_wr_valid_o && !done_o && !bank_release_o)
  `CFY_ASSERT_NEVER(a_start_busy,
                    start_i && (active_q || read_valid_q || data_valid_q || l1_valid_q))
  `CFY_ASSERT(
      a_start_n_range,
      start_i |-> start_n_log2_i >= N_LOG2_W'(LOG2_NMIN) && start_n_log2_i <= N_LOG2_W'(LOG2_NMAX))
  `CFY_ASSERT(a_done_after_write, done_o |-> $past(l1_wr_valid_o))
  `CFY_ASSERT(a_hi_row_range, bank_rd_valid_o |-> 32'(bank_rd_hi_row_o) < NMAX / PCMS_PAIRS)
  `CFY_ASSERT_KNOWN(a_ctrl_known, {done_o, bank_rd_valid_o, bank_release_o, l1_wr_valid_o})
  `CFY_ASSERT(a_rd_known, bank_rd_valid_o |-> !$isunknown({bank_rd_bank_o, bank_rd_lo_row_o,
                                                           bank_rd_hi_row_o}))
  `CFY_COVER(c_back_to_back, done_o && start_i)

endmodule
