// ============================================================================
// cfy_jobq_tcache.sv : table cache of the candidate checks
// ============================================================================

`include "cfy_assert.svh"

module cfy_jobq_tcache
  import cfy_pkg::*;
#(
    parameter  int unsigned MAP_ENTRIES = 4,
    parameter  int unsigned FRZ_ENTRIES = 8,
    localparam int unsigned MAP_W       = $clog2(MAP_ENTRIES),
    localparam int unsigned FRZ_W       = $clog2(FRZ_ENTRIES),
    localparam int unsigned N_W         = LOG2_NMAX + 1,
    localparam int unsigned ROW_W       = FRZ_W + FTAB_ROW_W
) (
    input logic clk_i,
    input logic rst_ni,

    // lookup of the candidate in the lookup stage; the clear empties the
    // cache for a new job
    input  logic                  lk_clear_i,
    input  logic [AXI_ADDR_W-1:0] lk_map_addr_i,
    input  logic [AXI_ADDR_W-1:0] lk_frz_addr_i,
    input  logic [  N_LOG2_W-1:0] lk_n_log2_i,
    input  logic [     TAG_W-1:0] lk_tag_i,
    output logic                  lk_map_hit_o,
    output logic [     MAP_W-1:0] lk_map_idx_o,
    output logic                  lk_frz_hit_o,
    output logic [     FRZ_W-1:0] lk_frz_idx_o,

    // entries held by later stages, never evicted
    input logic [MAP_ENTRIES-1:0] map_pinned_i,
    input logic [FRZ_ENTRIES-1:0] frz_pinned_i,

    // a read request taken claims its entry
    input  logic                  req_take_i,
    input  logic                  req_frozen_i,
    input  logic [     MAP_W-1:0] req_map_idx_i,
    input  logic [     FRZ_W-1:0] req_frz_idx_i,
    input  logic [AXI_ADDR_W-1:0] req_addr_i,
    input  logic [  N_LOG2_W-1:0] req_n_log2_i,
    input  logic [     TAG_W-1:0] req_tag_i,
    output logic                  req_ready_o,

    // table read data with ID 1
    input  logic                  rd_valid_i,
    output logic                  rd_ready_o,
    input  logic [AXI_DATA_W-1:0] rd_data_i,
    input  logic                  rd_last_i,
    input  logic                  rd_error_i,

    // tables of the candidate in the evaluate stage
    input  logic          [MAP_W-1:0] q_map_idx_i,
    input  logic          [FRZ_W-1:0] q_frz_idx_i,
    output logic                      q_ready_o,
    output logic                      q_error_o,
    output logic                      q_perm_o,
    output logic          [  N_W-1:0] q_ones_o,
    output subblock_map_t             q_map_o,

    // staged frozen sets
    input  logic                  stage_re_i,
    input  logic [     ROW_W-1:0] stage_raddr_i,
    output logic [AXI_DATA_W-1:0] stage_rdata_o
);

  localparam int unsigned ENTRY_W = (MAP_W > FRZ_W) ? MAP_W : FRZ_W;

  typedef struct packed {
    logic               frozen;
    logic [ENTRY_W-1:0] entry;
  } read_tag_t;

  // ==========================================================================
  // Tags and lookup
  // ==========================================================================

  // An entry hits from the cycle its read is requested, before its data has
  // returned. A miss never evicts an entry that a later stage still holds.
  // Entries are emptied when a job's first candidate enters the lookup, but
  // the read of the job ahead may claim an entry in that cycle, so each entry
  // also keeps the low tag bit of its job and serves no other job.
  logic          [MAP_ENTRIES-1:0]                 map_found_q;
  logic          [MAP_ENTRIES-1:0]                 map_job_q;
  logic          [MAP_ENTRIES-1:0]                 map_ready_q;
  logic          [MAP_ENTRIES-1:0][AXI_ADDR_W-1:0] map_tag_q;
  logic          [MAP_ENTRIES-1:0]                 map_error_q;
  logic          [MAP_ENTRIES-1:0]                 map_perm_q;
  subblock_map_t [MAP_ENTRIES-1:0]                 map_data_q;
  logic          [FRZ_ENTRIES-1:0]                 frz_found_q;
  logic          [FRZ_ENTRIES-1:0]                 frz_job_q;
  logic          [FRZ_ENTRIES-1:0]                 frz_ready_q;
  logic          [FRZ_ENTRIES-1:0][AXI_ADDR_W-1:0] frz_tag_q;
  logic          [FRZ_ENTRIES-1:0][  N_LOG2_W-1:0] frz_n_q;
  logic          [FRZ_ENTRIES-1:0]                 frz_error_q;
  logic          [FRZ_ENTRIES-1:0][       N_W-1:0] frz_ones_q;

  logic          [MAP_ENTRIES-1:0]                 map_match;
  logic          [FRZ_ENTRIES-1:0]                 frz_match;
  logic          [      MAP_W-1:0]                 map_hit_idx;
  logic          [      FRZ_W-1:0]                 frz_hit_idx;
  logic          [      MAP_W-1:0]                 map_victim;
  logic          [      FRZ_W-1:0]                 frz_victim;
  logic          [      MAP_W-1:0]                 map_next_q;
  logic          [      FRZ_W-1:0]                 frz_next_q;

  `CFY_ELAB_ASSERT(
      g_entries_chk,
      MAP_ENTRIES >= 2 && (MAP_ENTRIES & (MAP_ENTRIES - 1)) == 0 && FRZ_ENTRIES >= 2 && (FRZ_ENTRIES & (FRZ_ENTRIES - 1)) == 0,
      "cfy_jobq_tcache: entry counts must be powers of two >= 2")

  for (genvar i = 0; i < MAP_ENTRIES; i++) begin : g_map_match
    assign map_match[i] = map_found_q[i] && map_job_q[i] == lk_tag_i[0] &&
                          map_tag_q[i] == lk_map_addr_i;
  end

  for (genvar i = 0; i < FRZ_ENTRIES; i++) begin : g_frz_match
    assign frz_match[i] = frz_found_q[i] && frz_job_q[i] == lk_tag_i[0] &&
                          frz_tag_q[i] == lk_frz_addr_i && frz_n_q[i] == lk_n_log2_i;
  end

  // Victims rotate from the next pointer past the pinned entries. The table
  // stage pins fewer entries than each cache holds, so a victim always exists.
  always_comb begin
    map_hit_idx = '0;
    frz_hit_idx = '0;
    map_victim  = map_next_q;
    frz_victim  = frz_next_q;
    for (int i = 0; i < MAP_ENTRIES; i++) begin
      if (map_match[i]) map_hit_idx = MAP_W'(i);
    end
    for (int i = 0; i < FRZ_ENTRIES; i++) begin
      if (frz_match[i]) frz_hit_idx = FRZ_W'(i);
    end
    for (int i = MAP_ENTRIES - 1; i >= 0; i--) begin
      if (!map_pinned_i[map_next_q+MAP_W'(i)]) map_victim = map_next_q + MAP_W'(i);
    end
    for (int i = FRZ_ENTRIES - 1; i >= 0; i--) begin
      if (!frz_pinned_i[frz_next_q+FRZ_W'(i)]) frz_victim = frz_next_q + FRZ_W'(i);
    end
  end

  assign lk_map_hit_o = |map_match;
  assign lk_frz_hit_o = |frz_match;
  assign lk_map_idx_o = (|map_match) ? map_hit_idx : map_victim;
  assign lk_frz_idx_o = (|frz_match) ? frz_hit_idx : frz_victim;

  // ==========================================================================
  // Reads in flight
  // ==========================================================================

  logic                  map_claim;
  logic                  frz_claim;
  read_tag_t             track_in;
  read_tag_t             track_head;
  logic                  track_valid;
  logic                  track_pop;
  logic      [      3:0] track_count;
  logic      [MAP_W-1:0] map_head;
  logic      [FRZ_W-1:0] frz_head;

  assign map_claim       = req_take_i && !req_frozen_i;
  assign frz_claim       = req_take_i && req_frozen_i;
  assign track_in.frozen = req_frozen_i;
  assign track_in.entry  = req_frozen_i ? ENTRY_W'(req_frz_idx_i) : ENTRY_W'(req_map_idx_i);
  assign map_head        = track_head.entry[MAP_W-1:0];
  assign frz_head        = track_head.entry[FRZ_W-1:0];

  // Two reads for each of the four candidates in lookup, wait and evaluate
  cfy_fifo #(
      .DEPTH        (8),
      .T            (read_tag_t),
      .CHECK_PUSH_HS(1'b0)
  ) u_track (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(req_take_i),
      .push_ready_o(req_ready_o),
      .push_data_i (track_in),
      .pop_valid_o (track_valid),
      .pop_ready_i (track_pop),
      .pop_data_o  (track_head),
      .count_o     (track_count)
  );

  logic unused_track_count;
  assign unused_track_count = ^track_count;

  // ==========================================================================
  // Table data
  // ==========================================================================

  logic                  map_beat;
  logic                  frz_beat;
  logic                  map_half_q;
  logic [FTAB_ROW_W-1:0] frz_row_q;
  logic                  frz_err_acc_q;
  logic                  map_err_acc_q;
  logic [ SUBBLOCKS-1:0] seen_q;
  logic [ SUBBLOCKS-1:0] seen_beat;
  logic [AXI_DATA_W-1:0] frz_mask;
  logic [  N_LOG2_W-1:0] frz_beat_n;

  assign rd_ready_o = 1'b1;
  assign map_beat   = rd_valid_i && track_valid && !track_head.frozen;
  assign frz_beat   = rd_valid_i && track_valid && track_head.frozen;
  assign track_pop  = rd_valid_i && rd_last_i;
  assign frz_beat_n = frz_n_q[frz_head];

  // sub-block values present in this beat
  always_comb begin
    seen_beat = '0;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      seen_beat[rd_data_i[8*b+:SUBBLOCK_W]] = 1'b1;
    end
  end

  // Frozen bits up to N
  always_comb begin
    frz_mask = '1;
    if (frz_beat_n == 4'd5) frz_mask = AXI_DATA_W'({32{1'b1}});
    else if (frz_beat_n == 4'd6) frz_mask = AXI_DATA_W'({64{1'b1}});
  end

  // Popcount pipeline
  logic [      3:0][5:0] chunk_q;
  logic                  chunk_valid_q;
  logic                  chunk_last_q;
  logic [FRZ_W-1:0]      chunk_entry_q;
  logic [  N_W-1:0]      ones_acc_q;
  logic [  N_W-1:0]      ones_sum;

  assign ones_sum = ones_acc_q + N_W'(chunk_q[0]) + N_W'(chunk_q[1]) +
                    N_W'(chunk_q[2]) + N_W'(chunk_q[3]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_found_q   <= '0;
      map_ready_q   <= '0;
      frz_found_q   <= '0;
      frz_ready_q   <= '0;
      map_next_q    <= '0;
      frz_next_q    <= '0;
      map_half_q    <= 1'b0;
      frz_row_q     <= '0;
      frz_err_acc_q <= 1'b0;
      map_err_acc_q <= 1'b0;
      seen_q        <= '0;
      chunk_valid_q <= 1'b0;
      chunk_last_q  <= 1'b0;
      ones_acc_q    <= '0;
    end else begin
      // cleared per job
      if (lk_clear_i) begin
        map_found_q <= '0;
        frz_found_q <= '0;
      end

      // miss claims entry
      if (map_claim) begin
        map_found_q[req_map_idx_i] <= 1'b1;
        map_ready_q[req_map_idx_i] <= 1'b0;
        map_next_q                 <= req_map_idx_i + 1'b1;
      end
      if (frz_claim) begin
        frz_found_q[req_frz_idx_i] <= 1'b1;
        frz_ready_q[req_frz_idx_i] <= 1'b0;
        frz_next_q                 <= req_frz_idx_i + 1'b1;
      end

      if (map_beat) begin
        map_half_q    <= !rd_last_i;
        map_err_acc_q <= rd_last_i ? 1'b0 : map_err_acc_q || rd_error_i;
        seen_q        <= rd_last_i ? '0 : seen_q | seen_beat;
        if (rd_last_i) map_ready_q[map_head] <= 1'b1;
      end

      chunk_valid_q <= frz_beat;
      chunk_last_q  <= frz_beat && rd_last_i;
      if (frz_beat) begin
        frz_row_q     <= rd_last_i ? '0 : frz_row_q + 1'b1;
        frz_err_acc_q <= rd_last_i ? 1'b0 : frz_err_acc_q || rd_error_i;
      end
      if (chunk_valid_q) begin
        ones_acc_q <= chunk_last_q ? '0 : ones_sum;
        if (chunk_last_q) frz_ready_q[chunk_entry_q] <= 1'b1;
      end
    end
  end

  // Cache contents
  always_ff @(posedge clk_i) begin
    if (map_claim) begin
      map_tag_q[req_map_idx_i] <= req_addr_i;
      map_job_q[req_map_idx_i] <= req_tag_i[0];
    end
    if (frz_claim) begin
      frz_tag_q[req_frz_idx_i] <= req_addr_i;
      frz_job_q[req_frz_idx_i] <= req_tag_i[0];
      frz_n_q[req_frz_idx_i]   <= req_n_log2_i;
    end
    if (map_beat) begin
      for (int b = 0; b < BEAT_BYTES; b++) begin
        map_data_q[map_head][BEAT_BYTES*map_half_q+b] <= rd_data_i[8*b+:SUBBLOCK_W];
      end
      if (rd_last_i) begin
        map_error_q[map_head] <= map_err_acc_q || rd_error_i;
        map_perm_q[map_head]  <= &(seen_q | seen_beat);
      end
    end
    if (frz_beat) begin
      chunk_entry_q <= frz_head;
      for (int c = 0; c < 4; c++) begin
        chunk_q[c] <= 6'($countones(rd_data_i[32*c+:32] & frz_mask[32*c+:32]));
      end
      if (rd_last_i) frz_error_q[frz_head] <= frz_err_acc_q || rd_error_i;
    end
    if (chunk_valid_q && chunk_last_q) frz_ones_q[chunk_entry_q] <= ones_sum;
  end

  assign q_ready_o = map_ready_q[q_map_idx_i] && frz_ready_q[q_frz_idx_i];
  assign q_error_o = map_error_q[q_map_idx_i] || frz_error_q[q_frz_idx_i];
  assign q_perm_o  = map_perm_q[q_map_idx_i];
  assign q_ones_o  = frz_ones_q[q_frz_idx_i];
  assign q_map_o   = map_data_q[q_map_idx_i];

  // Staged frozen sets
  cfy_ram_1r1w #(
      .WIDTH       (AXI_DATA_W),
      .DEPTH       (FRZ_ENTRIES * FROZEN_BEATS_MAX),
      .MIN_UTIL_PCT(SIZED_RAM_MIN_UTIL_PCT)
  ) u_stage (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (frz_beat),
      .waddr_i({frz_head, frz_row_q}),
      .wdata_i(rd_data_i),
      .re_i   (stage_re_i),
      .raddr_i(stage_raddr_i),
      .rdata_o(stage_rdata_o)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  `CFY_ASSERT_NEVER(a_beat_unexpected, rd_valid_i && !track_valid)
  `CFY_ASSERT_NEVER(a_evict_pinned_frz, frz_claim && frz_pinned_i[req_frz_idx_i])
  `CFY_ASSERT_NEVER(a_evict_pinned_map, map_claim && map_pinned_i[req_map_idx_i])
  `CFY_ASSERT(a_hit_onehot, $onehot0(map_match) && $onehot0(frz_match))
  `CFY_ASSERT_NEVER(a_map_beats, map_beat && !map_half_q && rd_last_i)

`ifdef CFY_ASSERT_ON
`ifndef SYNTHESIS
  // Whole job tag of each entry, to check that no job hits another's entry
  logic [MAP_ENTRIES-1:0][TAG_W-1:0] map_owner_q;
  logic [FRZ_ENTRIES-1:0][TAG_W-1:0] frz_owner_q;

  always_ff @(posedge clk_i) begin
    if (map_claim) map_owner_q[req_map_idx_i] <= req_tag_i;
    if (frz_claim) frz_owner_q[req_frz_idx_i] <= req_tag_i;
  end

  `CFY_ASSERT_NEVER(a_map_hit_other_job, lk_map_hit_o && map_owner_q[lk_map_idx_o] != lk_tag_i)
  `CFY_ASSERT_NEVER(a_frz_hit_other_job, lk_frz_hit_o && frz_owner_q[lk_frz_idx_o] != lk_tag_i)
`endif
`endif

endmodule
