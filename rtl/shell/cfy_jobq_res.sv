// ============================================================================
// cfy_jobq_res.sv : result record and payload write-back
// ============================================================================

`include "cfy_assert.svh"

module cfy_jobq_res
  import cfy_pkg::*;
#(
    parameter int unsigned CANDS = 16,
    parameter int unsigned BEATS = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // result addresses in list order
    input  logic                  push_valid_i,
    output logic                  push_ready_o,
    input  logic [AXI_ADDR_W-1:0] push_addr_i,
    input  logic                  push_write_i,
    input  logic                  push_list_error_i,
    input  logic                  push_last_i,
    input  logic                  push_self_i,
    input  logic [     TAG_W-1:0] push_tag_i,
    input  logic [RING_IDX_W-1:0] push_slot_i,
    input  logic [CAND_IDX_W-1:0] push_index_i,

    // aborted slots, including an abort taken in this cycle
    input logic [RING_MAX-1:0] aborted_i,

    // result beats from the decode core
    input  logic         res_valid_i,
    output logic         res_ready_o,
    input  result_beat_t res_i,

    // writes with ID 4
    output logic                  wr_req_valid_o,
    input  logic                  wr_req_ready_i,
    output logic [AXI_ADDR_W-1:0] wr_req_addr_o,
    output logic [           8:0] wr_req_beats_o,
    output logic                  wr_valid_o,
    input  logic                  wr_ready_i,
    output logic [AXI_DATA_W-1:0] wr_data_o,
    input  logic                  wr_done_valid_i,
    input  logic                  wr_done_error_i,

    // one summary per job with candidates, in job order
    output logic                  sum_valid_o,
    input  logic                  sum_ready_i,
    output logic                  sum_list_error_o,
    output logic                  sum_result_error_o,
    output logic [CAND_IDX_W-1:0] sum_first_fail_o,
    output logic [CAND_CNT_W-1:0] sum_completed_o,

    // events
    output logic ev_crc_pass_o,
    output logic ev_crc_fail_o,
    output logic ev_early_term_o,
    output logic ev_aborted_o,
    output logic ev_error_o,
    output logic ev_write_error_o,

    output logic busy_o
);

  localparam int unsigned REC_W = $bits(result_rec_t);
  localparam int unsigned ADDR_EW = AXI_ADDR_W + 4 + TAG_W + RING_IDX_W + CAND_IDX_W;
  localparam int unsigned TRACK_W = 3 + CAND_IDX_W;
  localparam int unsigned REQ_W = AXI_ADDR_W + 4;

  // ==========================================================================
  // Result addresses
  // ==========================================================================

  logic                       addr_valid;
  logic                       addr_pop;
  logic [        ADDR_EW-1:0] addr_head;
  logic [     AXI_ADDR_W-1:0] head_addr;
  logic                       head_write;
  logic                       head_list_error;
  logic                       head_last;
  logic                       head_self;
  logic [          TAG_W-1:0] head_tag;
  logic [     RING_IDX_W-1:0] head_slot;
  logic [     CAND_IDX_W-1:0] head_index;
  logic [$clog2(CANDS+1)-1:0] addr_count_unused;
  logic [$clog2(CANDS+1)-1:0] track_count_unused;
  logic [$clog2(CANDS+1)-1:0] done_count_unused;
  logic [$clog2(BEATS+1)-1:0] data_count_unused;
  logic [                2:0] req_count_unused;
  logic                       done_ready_unused;

  cfy_fifo #(
      .WIDTH(ADDR_EW),
      .DEPTH(CANDS)
  ) u_addr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready_o),
      .push_data_i({
        push_addr_i,
        push_write_i,
        push_list_error_i,
        push_last_i,
        push_self_i,
        push_tag_i,
        push_slot_i,
        push_index_i
      }),
      .pop_valid_o(addr_valid),
      .pop_ready_i(addr_pop),
      .pop_data_o(addr_head),
      .count_o(addr_count_unused)
  );

  assign {head_addr, head_write, head_list_error, head_last, head_self, head_tag, head_slot,
          head_index} = addr_head;

  // ==========================================================================
  // Record repacking
  // ==========================================================================

  // A candidate of a job dropped before its first token never reaches the
  // decode core. Its record is made here when it reaches the head, between
  // the beat streams of the core's candidates.
  result_beat_t                  beat;
  logic                          beat_valid;
  logic                          self_beat;
  logic                          in_cand_q;
  result_rec_t                   rec;
  logic                          aborted;
  logic                          has_payload;
  logic         [AXI_DATA_W-1:0] rec_beat;
  cand_status_e                  rec_status;

  assign self_beat = addr_valid && head_self && !in_cand_q;

  result_rec_t self_rec;

  always_comb begin
    self_rec        = '0;
    self_rec.status = CST_ABORTED;
    self_rec.tag    = head_tag;
    self_rec.index  = head_index;
    beat            = res_i;
    if (self_beat) begin
      beat                 = '0;
      beat.record          = 1'b1;
      beat.last            = 1'b1;
      beat.data[REC_W-1:0] = self_rec;
    end
  end

  assign beat_valid  = self_beat || res_valid_i;
  assign rec         = beat.data[REC_W-1:0];
  assign aborted     = aborted_i[head_slot] && rec.status != CST_BUS_ERROR;
  assign rec_status  = aborted ? CST_ABORTED : rec.status;
  assign has_payload = !aborted && rec.status inside {CST_CRC_PASS, CST_CRC_FAIL};

  // An abort keeps the identity and combining flag, and never masks a bus error
  always_comb begin
    rec_beat        = '0;
    rec_beat[3:0]   = rec_status;
    rec_beat[6]     = rec.comb_updated;
    rec_beat[29:24] = rec.index;
    rec_beat[39:32] = rec.tag;
    if (!aborted) begin
      rec_beat[4]     = rec.crc_pass;
      rec_beat[5]     = rec.early_term;
      rec_beat[10:8]  = rec.position;
      rec_beat[21:11] = has_payload ? rec.payload_bits : '0;
      rec_beat[59:48] = rec.best_pm;
      rec_beat[83:64] = rec.offset;
    end
  end

  // ==========================================================================
  // Beat intake
  // ==========================================================================

  logic                  data_ready;
  logic                  data_push;
  logic [AXI_DATA_W-1:0] data_in;
  logic                  req_ready;
  logic                  track_ready;
  logic                  beat_ready;
  logic                  beat_take;
  logic                  record_take;
  logic                  cand_end;
  logic                  cur_keep_q;
  logic                  cur_write_q;
  logic [AXI_ADDR_W-1:0] cur_addr_q;
  logic [           3:0] cur_beats_q;
  logic                  cur_list_error_q;
  logic                  cur_last_q;
  logic [CAND_IDX_W-1:0] cur_index_q;
  logic                  end_write;
  logic [AXI_ADDR_W-1:0] end_addr;
  logic [           3:0] end_beats;
  logic                  end_list_error;
  logic                  end_last;
  logic [CAND_IDX_W-1:0] end_index;

  assign beat_ready = data_ready && (!beat.record || addr_valid) &&
                      (!beat.last || (req_ready && track_ready));
  assign res_ready_o = beat_ready && !self_beat;
  assign beat_take = beat_valid && beat_ready;
  assign record_take = beat_take && beat.record;
  assign cand_end = beat_take && beat.last;
  assign addr_pop = record_take;

  assign data_push = record_take ? head_write : (beat_take && cur_keep_q);
  assign data_in = beat.record ? rec_beat : beat.data;

  // A record and its payload are one request, so the record beat takes the
  // candidate state from the address entry rather than from the registers.
  assign end_write = beat.record ? head_write : cur_write_q;
  assign end_addr = beat.record ? head_addr : cur_addr_q;
  assign end_beats = beat.record ? 4'd1 : cur_beats_q + {3'b0, cur_keep_q};
  assign end_list_error = beat.record ? head_list_error : cur_list_error_q;
  assign end_last = beat.record ? head_last : cur_last_q;
  assign end_index = beat.record ? head_index : cur_index_q;

  // A core candidate whose record is taken and whose last beat is not
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_cand_q <= 1'b0;
    else if (cand_end) in_cand_q <= 1'b0;
    else if (record_take) in_cand_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_keep_q       <= 1'b0;
      cur_write_q      <= 1'b0;
      cur_addr_q       <= '0;
      cur_beats_q      <= '0;
      cur_list_error_q <= 1'b0;
      cur_last_q       <= 1'b0;
      cur_index_q      <= '0;
    end else if (record_take) begin
      cur_keep_q       <= head_write && has_payload;
      cur_write_q      <= head_write;
      cur_addr_q       <= head_addr;
      cur_beats_q      <= 4'd1;
      cur_list_error_q <= head_list_error;
      cur_last_q       <= head_last;
      cur_index_q      <= head_index;
    end else if (beat_take && cur_keep_q) begin
      cur_beats_q <= cur_beats_q + 1'b1;
    end
  end

  cfy_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BEATS)
  ) u_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(data_push),
      .push_ready_o(data_ready),
      .push_data_i (data_in),
      .pop_valid_o (wr_valid_o),
      .pop_ready_i (wr_ready_i),
      .pop_data_o  (wr_data_o),
      .count_o     (data_count_unused)
  );

  // ==========================================================================
  // Write requests
  // ==========================================================================

  logic [REQ_W-1:0] req_head;

  cfy_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(4)
  ) u_req (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(cand_end && end_write),
      .push_ready_o(req_ready),
      .push_data_i ({end_addr, end_beats}),
      .pop_valid_o (wr_req_valid_o),
      .pop_ready_i (wr_req_ready_i),
      .pop_data_o  (req_head),
      .count_o     (req_count_unused)
  );

  assign wr_req_addr_o  = req_head[REQ_W-1:4];
  assign wr_req_beats_o = 9'(req_head[3:0]);

  // ==========================================================================
  // Write responses
  // ==========================================================================

  logic                  track_valid;
  logic                  track_pop;
  logic [   TRACK_W-1:0] track_head;
  logic                  tr_write;
  logic                  tr_list_error;
  logic                  tr_last;
  logic [CAND_IDX_W-1:0] tr_index;
  logic                  done_valid;
  logic                  done_error;
  logic                  sum_full_q;
  logic                  err_seen_q;
  logic [CAND_IDX_W-1:0] first_fail_q;
  logic [CAND_CNT_W-1:0] completed_q;
  logic                  list_error_q;
  logic                  tr_error;

  cfy_fifo #(
      .WIDTH(TRACK_W),
      .DEPTH(CANDS)
  ) u_track (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(cand_end),
      .push_ready_o(track_ready),
      .push_data_i ({end_write, end_list_error, end_last, end_index}),
      .pop_valid_o (track_valid),
      .pop_ready_i (track_pop),
      .pop_data_o  (track_head),
      .count_o     (track_count_unused)
  );

  assign {tr_write, tr_list_error, tr_last, tr_index} = track_head;

  // Every write request has a tracking entry, so the response FIFO never
  // holds more than the tracking FIFO.
  cfy_fifo #(
      .WIDTH        (1),
      .DEPTH        (CANDS),
      .CHECK_PUSH_HS(1'b0)
  ) u_done (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(wr_done_valid_i),
      .push_ready_o(done_ready_unused),
      .push_data_i (wr_done_error_i),
      .pop_valid_o (done_valid),
      .pop_ready_i (track_pop && tr_write),
      .pop_data_o  (done_error),
      .count_o     (done_count_unused)
  );

  assign tr_error = tr_write && done_error;
  assign track_pop = track_valid && (!tr_write || done_valid) && !(tr_last && sum_full_q &&
                                                                  !sum_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_seen_q   <= 1'b0;
      first_fail_q <= '0;
      completed_q  <= '0;
      list_error_q <= 1'b0;
    end else if (track_pop) begin
      if (tr_last) begin
        err_seen_q   <= 1'b0;
        first_fail_q <= '0;
        completed_q  <= '0;
        list_error_q <= 1'b0;
      end else begin
        err_seen_q   <= err_seen_q || tr_error;
        completed_q  <= completed_q + CAND_CNT_W'(tr_write);
        list_error_q <= list_error_q || tr_list_error;
        if (tr_error && !err_seen_q) first_fail_q <= tr_index;
      end
    end
  end

  logic                  sum_list_error_q;
  logic                  sum_result_error_q;
  logic [CAND_IDX_W-1:0] sum_first_fail_q;
  logic [CAND_CNT_W-1:0] sum_completed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_full_q         <= 1'b0;
      sum_list_error_q   <= 1'b0;
      sum_result_error_q <= 1'b0;
      sum_first_fail_q   <= '0;
      sum_completed_q    <= '0;
    end else begin
      if (sum_full_q && sum_ready_i) sum_full_q <= 1'b0;
      if (track_pop && tr_last) begin
        sum_full_q         <= 1'b1;
        sum_list_error_q   <= list_error_q || tr_list_error;
        sum_result_error_q <= err_seen_q || tr_error;
        sum_first_fail_q   <= (tr_error && !err_seen_q) ? tr_index : first_fail_q;
        sum_completed_q    <= completed_q + CAND_CNT_W'(tr_write);
      end
    end
  end

  assign sum_valid_o        = sum_full_q;
  assign sum_list_error_o   = sum_list_error_q;
  assign sum_result_error_o = sum_result_error_q;
  assign sum_first_fail_o   = sum_first_fail_q;
  assign sum_completed_o    = sum_completed_q;

  // ==========================================================================
  // Events
  // ==========================================================================

  logic [5:0] ev_q;
  logic       counted;

  // The entry that closes a failed list stands for no candidate.
  assign counted = record_take && !head_list_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q <= '0;
    end else begin
      ev_q[0] <= counted && rec_status == CST_CRC_PASS;
      ev_q[1] <= counted && rec_status == CST_CRC_FAIL;
      ev_q[2] <= counted && rec_status == CST_EARLY_TERM;
      ev_q[3] <= counted && rec_status == CST_ABORTED;
      ev_q[4] <= counted && rec_status inside {CST_MALFORMED, CST_BUS_ERROR, CST_LENGTH,
                                               CST_FRAMING};
      ev_q[5] <= track_pop && tr_error;
    end
  end

  assign ev_crc_pass_o    = ev_q[0];
  assign ev_crc_fail_o    = ev_q[1];
  assign ev_early_term_o  = ev_q[2];
  assign ev_aborted_o     = ev_q[3];
  assign ev_error_o       = ev_q[4];
  assign ev_write_error_o = ev_q[5];

  assign busy_o           = addr_valid || track_valid || wr_valid_o;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `CFY_ASSERT_STABLE_HS(a_res_hs, res_valid_i, res_ready_o, res_i)
  `CFY_ASSERT_STABLE_HS(a_sum_hs, sum_valid_o, sum_ready_i, {sum_list_error_o, sum_result_error_o,
                                                             sum_first_fail_o, sum_completed_o})
  `CFY_ASSERT_NEVER(a_record_order, record_take && rec.index != head_index)
  `CFY_ASSERT_NEVER(a_self_in_cand, self_beat && res_valid_i && !res_i.record)
  `CFY_ASSERT_NEVER(a_self_not_aborted, self_beat && !aborted)
  `CFY_COVER(c_self_record, self_beat && beat_take)
  `CFY_ASSERT_NEVER(a_record_no_addr, res_valid_i && res_i.record && !addr_valid)
  `CFY_ASSERT_NEVER(a_payload_len, cand_end && end_write && end_beats > 4'(1 + PAYLOAD_BEATS_MAX))
  `CFY_ASSERT_NEVER(a_done_overflow, wr_done_valid_i && done_valid && !track_valid)
  `CFY_ASSERT_KNOWN(a_ctrl_known, {res_ready_o, wr_req_valid_o, wr_valid_o, sum_valid_o})

endmodule
