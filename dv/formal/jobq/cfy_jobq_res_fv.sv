// ============================================================================
// cfy_jobq_res_fv.sv : formal harness of result write-back order
// ============================================================================

`include "cfy_fv.svh"

module cfy_jobq_res_fv
  import cfy_pkg::*;
#(
    parameter int unsigned CANDS    = 2,
    parameter int unsigned BEATS    = 4,
    parameter int unsigned LIST_MAX = 4,
    parameter int unsigned TRACK    = 4,
    parameter bit          REQUEST  = 1'b1,
    parameter bit          ORDER    = 1'b1,
    parameter bit          SUMMARY  = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // list side choices
    input logic                  push_valid_i,
    input logic                  watch_first_i,
    input logic                  watch_second_i,
    input logic                  watch_job_i,
    input logic                  push_write_i,
    input logic                  push_list_error_i,
    input logic                  push_last_i,
    input logic                  push_self_i,
    input logic [           1:0] push_payload_i,
    input cand_status_e          push_status_i,
    input logic [AXI_ADDR_W-1:0] push_addr_i,

    // decode core and bus choices
    input logic [RING_MAX-1:0] aborted_i,
    input logic                res_valid_i,
    input logic                wr_req_ready_i,
    input logic                wr_ready_i,
    input logic                wr_done_valid_i,
    input logic                wr_done_error_i,
    input logic                sum_ready_i
);

  localparam int unsigned INDEX_W = 2;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned PAY_W   = 2;
  localparam int unsigned KEEP_W  = 16;
  localparam int unsigned ENV_W   = 2;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [PAY_W-1:0] pay_t;

  // Two candidates (the second pushed after the first) and one job are
  // picked by the solver and followed through the queue, so the proof covers
  // every pair of candidates and every job. Their marks ride in the result
  // address, the record tag and the payload, the rest of which is free.
  typedef struct packed {
    logic              first;
    logic              second;
    logic              job;
    index_t            index;
    logic [KEEP_W-6:0] free;
  } mark_addr_t;

  typedef struct packed {
    logic         first;
    logic         second;
    index_t       index;
    pay_t         payload;
    cand_status_e status;
  } env_cand_t;

  // Harness state starts from its initial values, the design from reset
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  // ==========================================================================
  // Design under proof
  // ==========================================================================

  logic                  push_ready;
  logic [AXI_ADDR_W-1:0] push_addr;
  logic [RING_IDX_W-1:0] push_slot;
  logic [CAND_IDX_W-1:0] push_index;
  logic [     TAG_W-1:0] push_tag;
  logic                  res_ready;
  result_beat_t          res;
  logic                  wr_req_valid;
  logic [AXI_ADDR_W-1:0] wr_req_addr;
  logic [           8:0] wr_req_beats;
  logic                  wr_valid;
  logic [AXI_DATA_W-1:0] wr_data;
  logic                  sum_valid;
  logic                  sum_list_error;
  logic                  sum_result_error;
  logic [CAND_IDX_W-1:0] sum_first_fail;
  logic [CAND_CNT_W-1:0] sum_completed;
  logic [           5:0] events_unused;
  logic                  busy_unused;

  cfy_jobq_res #(
      .CANDS(CANDS),
      .BEATS(BEATS)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .push_valid_i      (push_valid_i),
      .push_ready_o      (push_ready),
      .push_addr_i       (push_addr),
      .push_write_i      (push_write_i),
      .push_list_error_i (push_list_error_i),
      .push_last_i       (push_last_i),
      .push_self_i       (push_self_i),
      .push_tag_i        (push_tag),
      .push_slot_i       (push_slot),
      .push_index_i      (push_index),
      .aborted_i         (aborted_i),
      .res_valid_i       (res_valid_i),
      .res_ready_o       (res_ready),
      .res_i             (res),
      .wr_req_valid_o    (wr_req_valid),
      .wr_req_ready_i    (wr_req_ready_i),
      .wr_req_addr_o     (wr_req_addr),
      .wr_req_beats_o    (wr_req_beats),
      .wr_valid_o        (wr_valid),
      .wr_ready_i        (wr_ready_i),
      .wr_data_o         (wr_data),
      .wr_done_valid_i   (wr_done_valid_i),
      .wr_done_error_i   (wr_done_error_i),
      .sum_valid_o       (sum_valid),
      .sum_ready_i       (sum_ready_i),
      .sum_list_error_o  (sum_list_error),
      .sum_result_error_o(sum_result_error),
      .sum_first_fail_o  (sum_first_fail),
      .sum_completed_o   (sum_completed),
      .ev_crc_pass_o     (events_unused[0]),
      .ev_crc_fail_o     (events_unused[1]),
      .ev_early_term_o   (events_unused[2]),
      .ev_aborted_o      (events_unused[3]),
      .ev_error_o        (events_unused[4]),
      .ev_write_error_o  (events_unused[5]),
      .busy_o            (busy_unused)
  );

  // ==========================================================================
  // Candidate list
  // ==========================================================================

  logic       push_take;
  logic [1:0] push_job_q;
  index_t     push_index_q;
  logic       first_set_q;
  logic       first_pick;
  logic       second_set_q;
  logic       second_pick;
  logic       job_set_q;
  logic       job_open_q;
  logic       job_pick;
  mark_addr_t push_mark;

  assign push_take   = push_valid_i && push_ready;
  assign first_pick  = push_take && watch_first_i && !first_set_q;
  assign second_pick = push_take && watch_second_i && first_set_q && !second_set_q;
  assign job_pick    = push_take && push_index_q == '0 && watch_job_i && !job_set_q;

  always_comb begin
    push_mark             = push_addr_i[KEEP_W-1:0];
    push_mark.first       = first_pick;
    push_mark.second      = second_pick;
    push_mark.job         = job_pick || job_open_q;
    push_mark.index       = push_index_q;
    push_addr             = push_addr_i;
    push_addr[KEEP_W-1:0] = push_mark;
  end

  assign push_slot  = RING_IDX_W'(push_job_q);
  assign push_index = CAND_IDX_W'(push_index_q);
  assign push_tag   = {first_pick, second_pick, (TAG_W - 2)'(0)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_job_q   <= '0;
      push_index_q <= '0;
    end else if (push_take) begin
      push_job_q   <= push_job_q + 2'(push_last_i);
      push_index_q <= push_last_i ? '0 : push_index_q + 1'b1;
    end
  end

  // A failed list ends with an entry that has no write and no payload. A
  // payload comes with the CRC pass and fail statuses only.
  `CFY_FV_ASSUME(m_list_end, !push_list_error_i || (push_last_i && !push_write_i))
  `CFY_FV_ASSUME(m_list_max, push_index_q != INDEX_W'(LIST_MAX - 1) || push_last_i)
  `CFY_FV_ASSUME(m_status_enum, push_status_i <= CST_ABORTED)
  `CFY_FV_ASSUME(m_payload_status,
                 (push_payload_i != '0) == (push_status_i inside {CST_CRC_PASS, CST_CRC_FAIL}))
  `CFY_FV_ASSUME(m_payload_list, !push_list_error_i || push_payload_i == '0)
  `CFY_FV_ASSUME(m_payload_beats, 32'(push_payload_i) < BEATS)

  // A candidate of a dropped job never reaches the core, and the result unit
  // writes its aborted record without a payload.
  `CFY_FV_ASSUME(m_self_aborted, !push_self_i || (push_status_i == CST_ABORTED &&
                                                  push_payload_i == '0))

  // ==========================================================================
  // Decode core result stream
  // ==========================================================================

  // The core sends each pushed candidate but a dropped one once, in list order, as a record
  // beat and then its payload beats. Beats come from harness state, so a
  // beat is held until it is taken.
  env_cand_t [(1 << ENV_W)-1:0] env_q;
  logic      [         ENV_W:0] env_wr_q;
  logic      [         ENV_W:0] env_rd_q;
  env_cand_t                    env_head;
  logic                         env_full;
  logic                         env_empty;
  pay_t                         env_beat_q;
  logic                         res_hold_q;
  logic                         res_take;
  result_rec_t                  res_rec;

  assign env_full  = (env_wr_q - env_rd_q) == (ENV_W + 1)'(1 << ENV_W);
  assign env_empty = env_wr_q == env_rd_q;
  assign env_head  = env_q[env_rd_q[ENV_W-1:0]];
  assign res_take  = res_valid_i && res_ready;

  always_comb begin
    res_rec        = '0;
    res_rec.status = env_head.status;
    res_rec.index  = CAND_IDX_W'(env_head.index);
    res_rec.tag    = {env_head.first, env_head.second, (TAG_W - 2)'(0)};
    res.record     = env_beat_q == '0;
    res.last       = env_beat_q == env_head.payload;
    res.data       = AXI_DATA_W'(res_rec);
    if (env_beat_q != '0) begin
      res.data = {1'b1, env_head.first, env_head.second, (AXI_DATA_W - 3)'(env_beat_q)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      env_wr_q   <= '0;
      env_rd_q   <= '0;
      env_beat_q <= '0;
      res_hold_q <= 1'b0;
    end else begin
      res_hold_q <= res_valid_i && !res_ready;
      if (push_take && !push_self_i) env_wr_q <= env_wr_q + 1'b1;
      if (res_take) begin
        env_beat_q <= res.last ? '0 : env_beat_q + 1'b1;
        if (res.last) env_rd_q <= env_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_take && !push_self_i) begin
      env_q[env_wr_q[ENV_W-1:0]] <= '{
          first: first_pick,
          second: second_pick,
          index: push_index_q,
          payload: push_payload_i,
          status: push_status_i
      };
    end
  end

  `CFY_FV_ASSUME(m_res_pushed, !res_valid_i || !env_empty)
  `CFY_FV_ASSUME(m_res_hold, !res_hold_q || res_valid_i)

  // ==========================================================================
  // Write engine
  // ==========================================================================

  logic       req_take;
  logic       beat_take;
  count_t     beat_index;
  mark_addr_t beat_addr;
  count_t     beat_total;
  mark_addr_t done_addr;
  mark_addr_t req_mark;

  cfy_jobq_fv_wr #(
      .TRACK  (TRACK),
      .KEEP_W (KEEP_W),
      .COUNT_W(COUNT_W)
  ) u_bus (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (wr_req_valid),
      .req_ready_i (wr_req_ready_i),
      .req_addr_i  (wr_req_addr),
      .req_beats_i (wr_req_beats),
      .wr_valid_i  (wr_valid),
      .wr_ready_i  (wr_ready_i),
      .done_valid_i(wr_done_valid_i),
      .req_take_o  (req_take),
      .beat_take_o (beat_take),
      .beat_index_o(beat_index),
      .beat_addr_o (beat_addr),
      .beat_total_o(beat_total),
      .done_addr_o (done_addr)
  );

  assign req_mark = wr_req_addr[KEEP_W-1:0];

  // ==========================================================================
  // Followed candidates
  // ==========================================================================

  logic first_write_q;
  logic first_self_q;
  logic first_sent_q;
  pay_t first_pay_q;
  logic second_write_q;
  logic second_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_set_q    <= 1'b0;
      first_write_q  <= 1'b0;
      first_self_q   <= 1'b0;
      first_sent_q   <= 1'b0;
      first_pay_q    <= '0;
      second_set_q   <= 1'b0;
      second_write_q <= 1'b0;
      second_sent_q  <= 1'b0;
    end else begin
      if (first_pick) begin
        first_set_q   <= 1'b1;
        first_write_q <= push_write_i;
        first_self_q  <= push_self_i;
        first_pay_q   <= push_payload_i;
      end
      if (second_pick) begin
        second_set_q   <= 1'b1;
        second_write_q <= push_write_i;
      end
      if (req_take && req_mark.first) first_sent_q <= 1'b1;
      if (req_take && req_mark.second) second_sent_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Followed job
  // ==========================================================================

  // jobs_open_q counts started jobs whose summary is still to come
  logic   job_done_q;
  logic   job_closed_q;
  logic   job_list_error_q;
  logic   job_error_q;
  index_t job_first_fail_q;
  count_t job_writes_q;
  count_t job_resps_q;
  count_t job_ahead_q;
  count_t jobs_open_q;
  logic   job_due;
  logic   sum_take;

  assign sum_take = sum_valid && sum_ready_i;
  assign job_due  = job_set_q && !job_done_q && job_ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_set_q        <= 1'b0;
      job_open_q       <= 1'b0;
      job_done_q       <= 1'b0;
      job_closed_q     <= 1'b0;
      job_list_error_q <= 1'b0;
      job_error_q      <= 1'b0;
      job_first_fail_q <= '0;
      job_writes_q     <= '0;
      job_resps_q      <= '0;
      job_ahead_q      <= '0;
      jobs_open_q      <= '0;
    end else begin
      jobs_open_q <= jobs_open_q + count_t'(push_take && push_index_q == '0) - count_t'(sum_take);

      if (job_pick) begin
        job_set_q   <= 1'b1;
        job_ahead_q <= jobs_open_q - count_t'(sum_take);
      end else if (sum_take && job_ahead_q != '0) begin
        job_ahead_q <= job_ahead_q - 1'b1;
      end
      if (sum_take && job_due) job_done_q <= 1'b1;

      if (push_take && (job_pick || job_open_q)) begin
        job_open_q       <= !push_last_i;
        job_closed_q     <= push_last_i;
        job_list_error_q <= job_list_error_q || push_list_error_i;
        job_writes_q     <= job_writes_q + count_t'(push_write_i);
      end

      if (wr_done_valid_i && done_addr.job) begin
        job_resps_q <= job_resps_q + 1'b1;
        if (wr_done_error_i && !job_error_q) begin
          job_error_q      <= 1'b1;
          job_first_fail_q <= done_addr.index;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // harness bound: the core holds no more candidates than the model
  `CFY_FV_ASSERT(a_env_room, !push_take || !env_full)

  if (REQUEST) begin : g_request
    // requests only for written candidates, with the record and its payload
    `CFY_FV_ASSERT(a_req_written, !req_take || ((!req_mark.first || first_write_q) &&
                                                (!req_mark.second || second_write_q)))
    `CFY_FV_ASSERT(a_req_beats, !req_take || (wr_req_beats >= 9'd1 &&
                                              (!req_mark.first ||
                                               wr_req_beats <= 9'd1 + 9'(first_pay_q))))
  end

  if (ORDER) begin : g_order
    // write requests in list order, one per written candidate
    `CFY_FV_ASSERT(a_req_once, !req_take || ((!req_mark.first || !first_sent_q) &&
                                             (!req_mark.second || !second_sent_q)))
    `CFY_FV_ASSERT(a_req_order, !req_take || !req_mark.second || first_sent_q || !first_write_q)

    // every burst starts with the record of its own candidate
    `CFY_FV_ASSERT(a_rec_first, !beat_take || beat_index != '0 ||
                                (!wr_data[AXI_DATA_W-1] && wr_data[39] == beat_addr.first &&
                                 wr_data[38] == beat_addr.second))
    `CFY_FV_ASSERT(a_rec_beats, !beat_take || beat_index != '0 || !beat_addr.first ||
                                beat_total == ((wr_data[3:0] == CST_ABORTED) ?
                                               count_t'(1) : count_t'(1) + count_t'(first_pay_q)))
    `CFY_FV_ASSERT(a_payload_order, !beat_take || beat_index == '0 ||
                                    (wr_data[AXI_DATA_W-1] &&
                                     wr_data[AXI_DATA_W-2] == beat_addr.first &&
                                     wr_data[AXI_DATA_W-3] == beat_addr.second &&
                                     (!beat_addr.first || wr_data[COUNT_W-1:0] == beat_index)))
  end

  if (SUMMARY) begin : g_summary
    // one summary per job, in job order, after every response of the job
    `CFY_FV_ASSERT(a_sum_started, !sum_valid || jobs_open_q != '0)
    `CFY_FV_ASSERT(a_sum_closed, !sum_valid || !job_due || job_closed_q)
    `CFY_FV_ASSERT(a_sum_after_resp, !sum_valid || !job_due || job_resps_q == job_writes_q)
    `CFY_FV_ASSERT(a_sum_completed, !sum_valid || !job_due ||
                                    sum_completed == CAND_CNT_W'(job_writes_q))
    `CFY_FV_ASSERT(a_sum_list_error, !sum_valid || !job_due ||
                                     sum_list_error == job_list_error_q)
    `CFY_FV_ASSERT(a_sum_result_error, !sum_valid || !job_due ||
                                       sum_result_error == job_error_q)
    `CFY_FV_ASSERT(a_sum_first_fail, !sum_valid || !job_due ||
                                     sum_first_fail == CAND_IDX_W'(job_first_fail_q))
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  `CFY_FV_COVER(c_second_sent, req_take && req_mark.second && first_write_q && first_pay_q != '0)
  `CFY_FV_COVER(c_rec_aborted, beat_take && beat_index == '0 && wr_data[3:0] == CST_ABORTED)
  `CFY_FV_COVER(c_rec_self, beat_take && beat_index == '0 && beat_addr.first && first_self_q)
  `CFY_FV_COVER(c_sum_error, sum_take && job_due && job_error_q && job_writes_q == count_t'(2))

endmodule
