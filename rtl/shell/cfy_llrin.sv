// ============================================================================
// cfy_llrin.sv : LLR front end with ping-pong accumulator banks
// ============================================================================

`include "cfy_assert.svh"

module cfy_llrin
  import cfy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [LLR_TDATA_W-1:0] s_llr_tdata_i,
    input  logic                   s_llr_tlast_i,
    input  logic [LLR_TUSER_W-1:0] s_llr_tuser_i,
    input  logic                   s_llr_tvalid_i,
    output logic                   s_llr_tready_o,

    input  logic        cand_valid_i,
    output logic        cand_ready_o,
    input  cand_token_t cand_i,

    input logic             abort_valid_i,
    input logic [TAG_W-1:0] abort_tag_i,

    output logic                  comb_rd_req_valid_o,
    input  logic                  comb_rd_req_ready_i,
    output logic [AXI_ADDR_W-1:0] comb_rd_req_addr_o,
    output logic [           7:0] comb_rd_req_beats_o,
    input  logic                  comb_rd_valid_i,
    output logic                  comb_rd_ready_o,
    input  logic [AXI_DATA_W-1:0] comb_rd_data_i,
    input  logic                  comb_rd_last_i,
    input  logic                  comb_rd_error_i,
    output logic                  comb_wr_req_valid_o,
    input  logic                  comb_wr_req_ready_i,
    output logic [AXI_ADDR_W-1:0] comb_wr_req_addr_o,
    output logic [           7:0] comb_wr_req_beats_o,
    output logic                  comb_wr_valid_o,
    input  logic                  comb_wr_ready_i,
    output logic [AXI_DATA_W-1:0] comb_wr_data_o,
    output logic                  comb_wr_last_o,
    input  logic                  comb_wr_done_valid_i,
    input  logic                  comb_wr_done_error_i,

    output logic        bank_valid_o,
    input  logic        bank_ready_i,
    output bank_token_t bank_o,

    input  logic                             bank_rd_valid_i,
    input  logic                             bank_rd_bank_i,
    input  logic [     POS_W-5:0]            bank_rd_lo_row_i,
    input  logic [     POS_W-5:0]            bank_rd_hi_row_i,
    output logic [PCMS_PAIRS-1:0][LLR_W-1:0] bank_rd_lo_o,
    output logic [PCMS_PAIRS-1:0][LLR_W-1:0] bank_rd_hi_o,

    input logic bank_release_i,
    input logic bank_release_id_i
);

  localparam int unsigned BANK_LANES = LLR_PER_BEAT;
  localparam int unsigned ROWS = NMAX / BANK_LANES;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned CB_W = POS_W + 1;
  localparam int unsigned COMB_LANES = AXI_DATA_W / (8 * COMB_ENTRY_BYTES);
  localparam int unsigned COMB_BEATS = NMAX / COMB_LANES;
  localparam int unsigned COMB_BEAT_W = $clog2(COMB_BEATS);
  localparam int unsigned COMB_W = 8 * COMB_ENTRY_BYTES;

  typedef struct packed {
    logic [LLR_TDATA_W-1:0] data;
    logic                   last;
    logic [LLR_TUSER_W-1:0] user;
  } llr_beat_t;

  // ==========================================================================
  // Input skid
  // ==========================================================================

  // The stream is refused until the first edge after reset, so no beat is
  // taken while the unit is held in reset.
  logic      run_q;
  logic      skid_ready;
  logic      beat_valid;
  logic      beat_ready;
  llr_beat_t beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  assign s_llr_tready_o = skid_ready && run_q;

  cfy_skid #(
      .T(llr_beat_t)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_llr_tvalid_i && run_q),
      .in_ready_o (skid_ready),
      .in_data_i  ({s_llr_tdata_i, s_llr_tlast_i, s_llr_tuser_i}),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_ready),
      .out_data_o (beat)
  );

  // ==========================================================================
  // Framing and control
  // ==========================================================================

  logic                                         route_valid;
  logic                                         route_ready;
  logic          [ BANK_LANES-1:0]              route_keep;
  logic          [       CB_W-1:0]              route_k0;
  logic                                         route_bank;
  logic          [            1:0]              route_busy;
  logic          [            1:0]              pipe_busy;
  logic          [            1:0]              bank_busy;
  logic          [   N_LOG2_W-1:0]              cfg_n_log2;
  subblock_map_t                                cfg_map;
  logic          [            1:0]              bank_clear;
  logic          [            1:0]              bank_loaded;
  logic          [            1:0][SHIFT_W-1:0] bank_shift;
  logic          [            1:0]              bank_shorten;
  logic                                         load_bank;
  logic          [ BANK_LANES-1:0]              load_valid;
  logic          [      ROW_W-1:0]              load_row;
  acc_t          [ BANK_LANES-1:0]              load_acc;
  logic                                         wb_active;
  logic                                         wb_bank;
  logic          [COMB_BEAT_W-1:0]              wb_beat;
  logic          [ AXI_DATA_W-1:0]              wb_data;

  cfy_llrin_frame u_frame (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .beat_valid_i        (beat_valid),
      .beat_ready_o        (beat_ready),
      .beat_last_i         (beat.last),
      .beat_user_i         (beat.user),
      .cand_valid_i        (cand_valid_i),
      .cand_ready_o        (cand_ready_o),
      .cand_i              (cand_i),
      .abort_valid_i       (abort_valid_i),
      .abort_tag_i         (abort_tag_i),
      .route_valid_o       (route_valid),
      .route_ready_i       (route_ready),
      .route_keep_o        (route_keep),
      .route_k0_o          (route_k0),
      .route_bank_o        (route_bank),
      .cfg_n_log2_o        (cfg_n_log2),
      .cfg_map_o           (cfg_map),
      .pipe_busy_i         (pipe_busy),
      .bank_clear_o        (bank_clear),
      .bank_loaded_o       (bank_loaded),
      .bank_shift_o        (bank_shift),
      .bank_shorten_o      (bank_shorten),
      .load_bank_o         (load_bank),
      .load_valid_o        (load_valid),
      .load_row_o          (load_row),
      .load_acc_o          (load_acc),
      .wb_active_o         (wb_active),
      .wb_bank_o           (wb_bank),
      .wb_beat_o           (wb_beat),
      .wb_data_i           (wb_data),
      .comb_rd_req_valid_o (comb_rd_req_valid_o),
      .comb_rd_req_ready_i (comb_rd_req_ready_i),
      .comb_rd_req_addr_o  (comb_rd_req_addr_o),
      .comb_rd_req_beats_o (comb_rd_req_beats_o),
      .comb_rd_valid_i     (comb_rd_valid_i),
      .comb_rd_ready_o     (comb_rd_ready_o),
      .comb_rd_data_i      (comb_rd_data_i),
      .comb_rd_last_i      (comb_rd_last_i),
      .comb_rd_error_i     (comb_rd_error_i),
      .comb_wr_req_valid_o (comb_wr_req_valid_o),
      .comb_wr_req_ready_i (comb_wr_req_ready_i),
      .comb_wr_req_addr_o  (comb_wr_req_addr_o),
      .comb_wr_req_beats_o (comb_wr_req_beats_o),
      .comb_wr_valid_o     (comb_wr_valid_o),
      .comb_wr_ready_i     (comb_wr_ready_i),
      .comb_wr_data_o      (comb_wr_data_o),
      .comb_wr_last_o      (comb_wr_last_o),
      .comb_wr_done_valid_i(comb_wr_done_valid_i),
      .comb_wr_done_error_i(comb_wr_done_error_i),
      .bank_valid_o        (bank_valid_o),
      .bank_ready_i        (bank_ready_i),
      .bank_o              (bank_o),
      .bank_release_i      (bank_release_i),
      .bank_release_id_i   (bank_release_id_i)
  );

  // ==========================================================================
  // Rate recovery
  // ==========================================================================

  logic [BANK_LANES-1:0]            acc_valid;
  logic [BANK_LANES-1:0][ROW_W-1:0] acc_row;
  llr_t [BANK_LANES-1:0]            acc_llr;
  logic                             acc_bank;

  cfy_llrin_route u_route (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .n_log2_i    (cfg_n_log2),
      .map_i       (cfg_map),
      .bank_i      (route_bank),
      .beat_valid_i(route_valid),
      .beat_ready_o(route_ready),
      .beat_data_i (beat.data),
      .beat_keep_i (route_keep),
      .beat_k0_i   (route_k0),
      .acc_valid_o (acc_valid),
      .acc_row_o   (acc_row),
      .acc_llr_o   (acc_llr),
      .acc_bank_o  (acc_bank),
      .busy_o      (route_busy)
  );

  // ==========================================================================
  // Banks
  // ==========================================================================

  // Read port 0 serves the low PCMS row or the write-back, port 1 the high
  // row. A bank under write-back has not been handed to PCMS yet.
  acc_t [1:0][1:0][BANK_LANES-1:0] rd_acc;
  logic [1:0][1:0][BANK_LANES-1:0] rd_written;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic                  writing_back;
    logic [1:0][ROW_W-1:0] rd_row;

    assign writing_back = wb_active && wb_bank == 1'(b);
    assign rd_row[0]    = writing_back ? ROW_W'(wb_beat >> 1) : bank_rd_lo_row_i;
    assign rd_row[1]    = bank_rd_hi_row_i;

    cfy_llrin_bank u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (bank_clear[b]),
        .loaded_i    (bank_loaded[b]),
        .acc_valid_i (acc_bank == 1'(b) ? acc_valid : '0),
        .acc_row_i   (acc_row),
        .acc_llr_i   (acc_llr),
        .load_valid_i(load_bank == 1'(b) ? load_valid : '0),
        .load_row_i  (load_row),
        .load_acc_i  (load_acc),
        .rd_row_i    (rd_row),
        .rd_acc_o    (rd_acc[b]),
        .rd_written_o(rd_written[b]),
        .busy_o      (bank_busy[b])
    );
  end

  assign pipe_busy = route_busy | bank_busy;

  // ==========================================================================
  // Channel LLR read
  // ==========================================================================

  function automatic llr_t channel_llr(acc_t acc, logic written, logic [SHIFT_W-1:0] shift,
                                       logic shorten);
    logic signed [ACC_W:0] rounded;
    logic signed [ACC_W:0] shifted;
    if (!written) return shorten ? llr_t'(LLR_MAX) : '0;
    rounded = (ACC_W + 1)'(acc);
    if (shift != '0) rounded = rounded + ((ACC_W + 1)'(1) <<< (shift - 1'b1));
    shifted = rounded >>> shift;
    if (shifted > (ACC_W + 1)'(LLR_MAX)) return llr_t'(LLR_MAX);
    if (shifted < -(ACC_W + 1)'(LLR_MAX)) return llr_t'(-LLR_MAX);
    return llr_t'(shifted);
  endfunction

  // The bank rows are registered before the shift and clamp, so the read
  // returns two cycles after the request.
  logic                                  raw_valid_q;
  acc_t [           1:0][BANK_LANES-1:0] raw_acc_q;
  logic [           1:0][BANK_LANES-1:0] raw_written_q;
  logic [   SHIFT_W-1:0]                 raw_shift_q;
  logic                                  raw_shorten_q;
  logic [PCMS_PAIRS-1:0][     LLR_W-1:0] rd_lo_q;
  logic [PCMS_PAIRS-1:0][     LLR_W-1:0] rd_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) raw_valid_q <= 1'b0;
    else raw_valid_q <= bank_rd_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (bank_rd_valid_i) begin
      raw_acc_q     <= rd_acc[bank_rd_bank_i];
      raw_written_q <= rd_written[bank_rd_bank_i];
      raw_shift_q   <= bank_shift[bank_rd_bank_i];
      raw_shorten_q <= bank_shorten[bank_rd_bank_i];
    end
    if (raw_valid_q) begin
      for (int lane = 0; lane < BANK_LANES; lane++) begin
        rd_lo_q[lane] <= channel_llr(
            raw_acc_q[0][lane], raw_written_q[0][lane], raw_shift_q, raw_shorten_q
        );
        rd_hi_q[lane] <= channel_llr(
            raw_acc_q[1][lane], raw_written_q[1][lane], raw_shift_q, raw_shorten_q
        );
      end
    end
  end

  assign bank_rd_lo_o = rd_lo_q;
  assign bank_rd_hi_o = rd_hi_q;

  // ==========================================================================
  // Write-back data
  // ==========================================================================

  always_comb begin
    wb_data = '0;
    for (int e = 0; e < COMB_LANES; e++) begin
      int unsigned lane;
      acc_t        value;
      lane = 32'(wb_beat[0]) * COMB_LANES + 32'(e);
      value = (rd_written[wb_bank][0][lane] || bank_loaded[wb_bank]) ?
              rd_acc[wb_bank][0][lane] : '0;
      wb_data[e*COMB_W+:COMB_W] = COMB_W'(value);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ASSERT_STABLE_HS(a_llr_hs, s_llr_tvalid_i, s_llr_tready_o, {s_llr_tdata_i, s_llr_tlast_i,
                                                                   s_llr_tuser_i})
  // Checked from the second edge in reset, because a reset already low at
  // time zero only takes effect at the first edge in simulation.
  `CFY_ASSERT_CLK(
      a_idle_in_reset, clk_i, 1'b1,
      !rst_ni ##1 !rst_ni |-> !s_llr_tready_o && !cand_ready_o && !bank_valid_o && !comb_rd_req_valid_o && !comb_rd_ready_o && !comb_wr_req_valid_o && !comb_wr_valid_o)
  `CFY_ASSERT_NEVER(a_pcms_reads_wb, bank_rd_valid_i && wb_active && bank_rd_bank_i == wb_bank)
  `CFY_ASSERT_KNOWN(a_out_known, {s_llr_tready_o, cand_ready_o, bank_valid_o, comb_rd_req_valid_o,
                                  comb_wr_req_valid_o, comb_wr_valid_o})

  // ==========================================================================
  // Stall rule of the LLR stream
  // ==========================================================================

  // The checks read the framing stage by name. They are not synthesized, and
  // keep their own count of the lane collisions rather than reuse the lane
  // issue of rate recovery.
`ifdef CFY_ASSERT_ON
`ifndef SYNTHESIS
  localparam int unsigned LANE_W = $clog2(BANK_LANES);
  localparam int unsigned COUNT_W = $clog2(BANK_LANES + 1);
  localparam int unsigned LARGE_N_LOG2 = 9;

  // Bank lane of a circular-buffer index after the sub-block map
  function automatic logic [LANE_W-1:0] bank_lane(logic [CB_W-1:0] index,
                                                  logic [N_LOG2_W-1:0] n_log2, subblock_map_t map);
    logic [  N_LOG2_W-1:0] block_shift;
    logic [SUBBLOCK_W-1:0] block;
    logic [    LANE_W-1:0] base;
    logic [    LANE_W-1:0] within_mask;
    block_shift = n_log2 - N_LOG2_W'(LOG2_NMIN);
    block       = SUBBLOCK_W'(index >> block_shift);
    base        = LANE_W'(POS_W'(map[block]) << block_shift);
    within_mask = LANE_W'((POS_W'(1) << block_shift) - POS_W'(1));
    return base | (index[LANE_W-1:0] & within_mask);
  endfunction

  // Cycles of a beat in lane issue
  logic [COUNT_W-1:0] beat_cycles;

  always_comb begin
    logic [BANK_LANES-1:0][COUNT_W-1:0] lane_count;
    lane_count  = '0;
    beat_cycles = '0;
    for (int j = 0; j < BANK_LANES; j++) begin
      if (route_keep[j]) begin
        lane_count[bank_lane(route_k0+CB_W'(j), cfg_n_log2, cfg_map)] += COUNT_W'(1);
      end
    end
    for (int lane = 0; lane < BANK_LANES; lane++) begin
      if (lane_count[lane] > beat_cycles) beat_cycles = lane_count[lane];
    end
  end

  // Beats in rate recovery: one queued and one in lane issue
  logic               route_take;
  logic               route_free;
  logic               issue_ending;
  logic               queued_q;
  logic [COUNT_W-1:0] queued_cycles_q;
  logic [COUNT_W-1:0] issue_left_q;

  assign route_take   = route_valid && route_ready;
  assign issue_ending = issue_left_q <= COUNT_W'(1);
  assign route_free   = !queued_q || issue_ending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q        <= 1'b0;
      queued_cycles_q <= '0;
      issue_left_q    <= '0;
    end else begin
      if (queued_q && issue_ending) issue_left_q <= queued_cycles_q;
      else if (issue_left_q != '0) issue_left_q <= issue_left_q - 1'b1;

      if (route_take) begin
        queued_q        <= 1'b1;
        queued_cycles_q <= beat_cycles;
      end else if (route_free) begin
        queued_q <= 1'b0;
      end
    end
  end

  // Beat at the buffer against the candidate in the receive stage
  logic             receiving;
  logic             receive_open;
  logic             receive_idle;
  logic             marked;
  logic [TAG_W-1:0] tag_diff;
  logic             beat_dropped;
  logic             beat_in_packet;
  logic             beat_due_drop;
  logic             beat_due_packet;
  logic             beat_due;

  assign receiving = u_frame.recv_valid_q && u_frame.recv_state_q == u_frame.R_RECV;
  assign receive_open = receiving && !u_frame.recv_aborted;
  assign receive_idle = !u_frame.recv_valid_q || u_frame.recv_state_q == u_frame.R_HAND ||
                        u_frame.recv_finish;
  assign marked = beat.user[0];
  assign tag_diff = beat.user[TAG_W:1] - u_frame.recv_q.tag;

  // Skipped up to the job marker, drained up to TLAST after a long packet, or
  // part of the packet. A marked beat of a later job ends the job and waits.
  always_comb begin
    beat_dropped   = 1'b0;
    beat_in_packet = 1'b0;
    if (u_frame.drain_tlast_q) begin
      beat_dropped = !marked;
    end else if (u_frame.need_marker_q) begin
      beat_dropped   = !marked || tag_diff[TAG_W-1];
      beat_in_packet = marked && tag_diff == '0;
    end else begin
      beat_in_packet = !marked;
    end
  end

  // A packet that failed its checks is dropped whole. Below N = 512 a beat
  // waits only for the collisions of the beats ahead of it.
  assign beat_due_drop   = receive_open && beat_valid &&
                           (beat_dropped || (beat_in_packet && u_frame.discard_q));
  assign beat_due_packet = receive_open && beat_valid && beat_in_packet && !u_frame.discard_q &&
                           route_free;
  assign beat_due = beat_due_drop || beat_due_packet;

  // Next candidate in the prepare stage
  logic head_token;
  logic head_bank;
  logic head_read;
  logic head_packet;
  logic head_read_last;
  logic finish_free;
  logic packet_end;

  logic first_due;
  logic read_due;

  assign head_token = u_frame.slot_q[0].valid;
  assign head_bank = u_frame.slot_q[0].has_bank || !u_frame.slot_q[0].need_bank;
  assign head_read = u_frame.slot_q[0].state == u_frame.P_DONE;
  assign head_packet = !u_frame.enter_aborted && !u_frame.enter_framed;
  assign head_read_last = u_frame.prep_load_last;
  assign finish_free = !(u_frame.recv_valid_q && u_frame.done_valid);
  assign packet_end = u_frame.recv_finish && beat_valid && beat_ready;

  // Conditions of the next packet, as the packet ahead ends or as the last
  // beat of the next candidate's combining read arrives
  assign first_due = packet_end && head_token && head_bank && head_read && head_packet &&
                     finish_free;
  assign read_due = head_read_last && receive_idle && head_bank && head_packet && finish_free;

  // Inside a packet
  `CFY_ASSERT(a_stall_in_packet, beat_due_packet |-> beat_ready)
  `CFY_ASSERT(a_stall_discard, beat_due_drop |-> beat_ready)
  `CFY_ASSERT(a_stall_large_n,
              route_valid && cfg_n_log2 >= N_LOG2_W'(LARGE_N_LOG2) |-> beat_cycles == COUNT_W'(1))
  `CFY_ASSERT(a_stall_lane_count, route_take |-> route_free)

  // Between packets
  `CFY_ASSERT(a_stall_first_beat, first_due |=> receiving && (beat_ready || !beat_due))
  `CFY_ASSERT(a_stall_after_read, read_due |=> receiving && (beat_ready || !beat_due))
  `CFY_COVER(c_stall_collision_wait, beat_valid && beat_in_packet && receive_open && !route_free)
  `CFY_COVER(c_stall_first_beat, first_due)
  `CFY_COVER(c_stall_after_read, read_due)
`endif
`endif

endmodule
