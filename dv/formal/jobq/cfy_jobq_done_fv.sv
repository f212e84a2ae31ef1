// ============================================================================
// cfy_jobq_done_fv.sv : formal harness of job completion order
// ============================================================================

`include "cfy_fv.svh"

module cfy_jobq_done_fv
  import cfy_pkg::*;
#(
    parameter int unsigned JOBS     = 2,
    parameter int unsigned INFLIGHT = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // firmware and fetch choices
    input logic        tail_step_i,
    input logic        job_valid_i,
    input job_status_e job_status_i,

    // result summary choices
    input logic                  sum_valid_i,
    input logic                  sum_list_error_i,
    input logic                  sum_result_error_i,
    input logic [CAND_IDX_W-1:0] sum_first_fail_i,
    input logic [CAND_CNT_W-1:0] sum_completed_i,

    // encode ring choices
    input logic        enc_valid_i,
    input job_status_e enc_status_i,

    // abort and bus choices
    input logic                  abort_req_valid_i,
    input logic [RING_IDX_W-1:0] abort_req_index_i,
    input logic                  wr_req_ready_i,
    input logic                  wr_ready_i,
    input logic                  wr_done_valid_i,
    input logic                  wr_done_error_i
);

  localparam int unsigned SIZE_LOG2 = 2;
  localparam int unsigned SLOTS     = 1 << SIZE_LOG2;
  localparam int unsigned KEEP_W    = 16;
  localparam int unsigned COUNT_W   = 4;

  typedef logic [SIZE_LOG2-1:0] slot_t;

  // Both rings sit in the low 64 KB, the encode ring at bit 15, so that the
  // model keeps enough of the address to tell the rings and slots apart.
  localparam logic [AXI_ADDR_W-1:0] DEC_BASE = AXI_ADDR_W'(0);
  localparam logic [AXI_ADDR_W-1:0] ENC_BASE = AXI_ADDR_W'(1 << 15);

  typedef struct packed {
    logic       enc;
    logic [2:0] zero;
    logic [5:0] slot;
    logic [5:0] offset;
  } word_addr_t;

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

  ring_cfg_t             dec_ring;
  logic [RING_IDX_W-1:0] dec_head;
  logic [RING_IDX_W-1:0] fetch;
  logic [     TAG_W-1:0] seq;
  logic                  job_ready;
  logic [RING_IDX_W-1:0] job_slot;
  logic                  sum_ready;
  logic                  enc_ready;
  logic [RING_IDX_W-1:0] enc_slot;
  logic [     TAG_W-1:0] enc_tag;
  logic                  enc_done;
  logic [  RING_MAX-1:0] aborted_unused;
  logic                  abort_valid_unused;
  logic [     TAG_W-1:0] abort_tag_unused;
  logic                  wr_req_valid;
  logic [AXI_ADDR_W-1:0] wr_req_addr;
  logic [           8:0] wr_req_beats;
  logic                  wr_valid;
  logic [AXI_DATA_W-1:0] wr_data;
  logic [           5:0] events_unused;
  logic [RING_IDX_W-1:0] ev_index_unused;
  logic                  ev_missed_unused;

  cfy_jobq_done #(
      .JOBS    (JOBS),
      .INFLIGHT(INFLIGHT)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .dec_ring_i        (dec_ring),
      .enc_base_i        (ENC_BASE),
      .dec_fetch_i       (fetch),
      .dec_seq_i         (seq),
      .dec_head_o        (dec_head),
      .job_valid_i       (job_valid_i),
      .job_ready_o       (job_ready),
      .job_slot_i        (job_slot),
      .job_tag_i         (seq),
      .job_status_i      (job_status_i),
      .sum_valid_i       (sum_valid_i),
      .sum_ready_o       (sum_ready),
      .sum_list_error_i  (sum_list_error_i),
      .sum_result_error_i(sum_result_error_i),
      .sum_first_fail_i  (sum_first_fail_i),
      .sum_completed_i   (sum_completed_i),
      .enc_valid_i       (enc_valid_i),
      .enc_ready_o       (enc_ready),
      .enc_slot_i        (enc_slot),
      .enc_tag_i         (enc_tag),
      .enc_status_i      (enc_status_i),
      .enc_done_o        (enc_done),
      .abort_req_valid_i (abort_req_valid_i),
      .abort_req_index_i (abort_req_index_i),
      .aborted_o         (aborted_unused),
      .abort_valid_o     (abort_valid_unused),
      .abort_tag_o       (abort_tag_unused),
      .wr_req_valid_o    (wr_req_valid),
      .wr_req_ready_i    (wr_req_ready_i),
      .wr_req_addr_o     (wr_req_addr),
      .wr_req_beats_o    (wr_req_beats),
      .wr_valid_o        (wr_valid),
      .wr_ready_i        (wr_ready_i),
      .wr_data_o         (wr_data),
      .wr_done_valid_i   (wr_done_valid_i),
      .wr_done_error_i   (wr_done_error_i),
      .ev_dec_done_o     (events_unused[0]),
      .ev_enc_done_o     (events_unused[1]),
      .ev_job_error_o    (events_unused[2]),
      .ev_list_error_o   (events_unused[3]),
      .ev_status_error_o (events_unused[4]),
      .ev_status_ring_o  (events_unused[5]),
      .ev_status_index_o (ev_index_unused),
      .ev_abort_missed_o (ev_missed_unused)
  );

  // ==========================================================================
  // Decode ring
  // ==========================================================================

  // Firmware queues at most 2^size - 1 jobs, and the fetch side hands them
  // over in ring order with the tag counted from reset.
  slot_t             tail_q;
  logic  [TAG_W-1:0] seq_q;
  logic              job_take;
  logic              job_hold_q;
  job_status_e       job_status_q;
  slot_t             queued;

  assign queued   = tail_q - slot_t'(dec_head);
  assign job_take = job_valid_i && job_ready;

  always_comb begin
    dec_ring           = '0;
    dec_ring.enable    = 1'b1;
    dec_ring.base      = DEC_BASE;
    dec_ring.size_log2 = RING_SIZE_W'(SIZE_LOG2);
    dec_ring.tail      = RING_IDX_W'(tail_q);
  end

  assign seq      = seq_q;
  assign fetch    = RING_IDX_W'(slot_t'(seq_q));
  assign job_slot = fetch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q       <= '0;
      seq_q        <= '0;
      job_hold_q   <= 1'b0;
      job_status_q <= JST_OK;
    end else begin
      if (tail_step_i && queued != slot_t'(SLOTS - 1)) tail_q <= tail_q + 1'b1;
      if (job_take) seq_q <= seq_q + 1'b1;
      job_hold_q   <= job_valid_i && !job_ready;
      job_status_q <= job_status_i;
    end
  end

  `CFY_FV_ASSUME(m_job_queued, !job_valid_i || slot_t'(seq_q) != tail_q)
  `CFY_FV_ASSUME(m_job_status, job_status_i inside {JST_OK, JST_DESC_FORMAT, JST_DESC_BUS})
  `CFY_FV_ASSUME(m_job_hold, !job_hold_q || (job_valid_i && job_status_i == job_status_q))

  // ==========================================================================
  // Result summaries
  // ==========================================================================

  // One summary per job with candidates, in job order, never ahead of its job
  localparam int unsigned SUM_W = CAND_IDX_W + CAND_CNT_W + 2;

  logic [COUNT_W-1:0] ok_jobs_q;
  logic [COUNT_W-1:0] sums_q;
  logic               sum_take;
  logic               sum_hold_q;
  logic [  SUM_W-1:0] sum_prev_q;
  logic [  SUM_W-1:0] sum_fields;

  assign sum_take   = sum_valid_i && sum_ready;
  assign sum_fields = {sum_list_error_i, sum_result_error_i, sum_first_fail_i, sum_completed_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ok_jobs_q  <= '0;
      sums_q     <= '0;
      sum_hold_q <= 1'b0;
      sum_prev_q <= '0;
    end else begin
      if (job_take && job_status_i == JST_OK) ok_jobs_q <= ok_jobs_q + 1'b1;
      if (sum_take) sums_q <= sums_q + 1'b1;
      sum_hold_q <= sum_valid_i && !sum_ready;
      sum_prev_q <= sum_fields;
    end
  end

  `CFY_FV_ASSUME(m_sum_after_job, !sum_valid_i || ok_jobs_q != sums_q)
  `CFY_FV_ASSUME(m_sum_hold, !sum_hold_q || (sum_valid_i && sum_fields == sum_prev_q))

  // ==========================================================================
  // Encode ring
  // ==========================================================================

  logic [TAG_W-1:0] enc_seq_q;
  logic             enc_take;
  logic             enc_hold_q;
  job_status_e      enc_status_q;

  assign enc_take = enc_valid_i && enc_ready;
  assign enc_slot = RING_IDX_W'(slot_t'(enc_seq_q));
  assign enc_tag  = enc_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_seq_q    <= '0;
      enc_hold_q   <= 1'b0;
      enc_status_q <= JST_OK;
    end else begin
      if (enc_take) enc_seq_q <= enc_seq_q + 1'b1;
      enc_hold_q   <= enc_valid_i && !enc_ready;
      enc_status_q <= enc_status_i;
    end
  end

  `CFY_FV_ASSUME(m_enc_status, enc_status_i inside {JST_OK, JST_ENC_LENGTH, JST_ENC_TABLE})
  `CFY_FV_ASSUME(m_enc_hold, !enc_hold_q || (enc_valid_i && enc_status_i == enc_status_q))

  // ==========================================================================
  // Write engine
  // ==========================================================================

  logic               req_take;
  logic               beat_take;
  logic [COUNT_W-1:0] beat_index_unused;
  word_addr_t         beat_addr;
  logic [COUNT_W-1:0] beat_total_unused;
  word_addr_t         done_addr;
  word_addr_t         req_word;

  cfy_jobq_fv_wr #(
      .TRACK  (4),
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
      .beat_index_o(beat_index_unused),
      .beat_addr_o (beat_addr),
      .beat_total_o(beat_total_unused),
      .done_addr_o (done_addr)
  );

  assign req_word = wr_req_addr[KEEP_W-1:0];

  // ==========================================================================
  // Status words
  // ==========================================================================

  logic [TAG_W-1:0]   dec_req_q;
  logic [TAG_W-1:0]   enc_req_q;
  logic [TAG_W-1:0]   dec_word_q;
  logic [TAG_W-1:0]   enc_word_q;
  logic [TAG_W-1:0]   dec_done_q;
  logic [COUNT_W-1:0] ok_words_q;
  logic [SLOTS-1:0]   slot_ok_q;
  job_status_e        [SLOTS-1:0] slot_status_q;
  logic               word_dec;
  logic               word_ok;
  job_status_e        word_status;
  slot_t              word_slot;
  logic [TAG_W-1:0]   word_tag;
  logic               word_done;

  assign word_dec    = beat_take && !beat_addr.enc;
  assign word_slot   = slot_t'(beat_addr.slot);
  assign word_ok     = slot_ok_q[word_slot];
  assign word_status = job_status_e'(wr_data[3:0]);
  assign word_done   = wr_data[4];
  assign word_tag    = wr_data[23:16];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_req_q     <= '0;
      enc_req_q     <= '0;
      dec_word_q    <= '0;
      enc_word_q    <= '0;
      dec_done_q    <= '0;
      ok_words_q    <= '0;
      slot_ok_q     <= '0;
      slot_status_q <= '0;
    end else begin
      if (req_take && !req_word.enc) dec_req_q <= dec_req_q + 1'b1;
      if (req_take && req_word.enc) enc_req_q <= enc_req_q + 1'b1;
      if (beat_take && beat_addr.enc) enc_word_q <= enc_word_q + 1'b1;
      if (word_dec) begin
        dec_word_q <= dec_word_q + 1'b1;
        if (word_ok) ok_words_q <= ok_words_q + 1'b1;
      end
      if (wr_done_valid_i && !done_addr.enc) dec_done_q <= dec_done_q + 1'b1;
      if (job_take) begin
        slot_ok_q[slot_t'(seq_q)]     <= job_status_i == JST_OK;
        slot_status_q[slot_t'(seq_q)] <= job_status_i;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // status words in ring order, one beat each, never ahead of their job
  `CFY_FV_ASSERT(a_req_beats, !req_take || wr_req_beats == 9'd1)
  `CFY_FV_ASSERT(a_req_addr, !req_take || (wr_req_addr[AXI_ADDR_W-1:KEEP_W] == '0 &&
                                           req_word.zero == '0 &&
                                           req_word.offset == 6'(STATUS_WORD_OFS)))
  `CFY_FV_ASSERT(a_dec_req_order, !req_take || req_word.enc ||
                                  req_word.slot == RING_IDX_W'(slot_t'(dec_req_q)))
  `CFY_FV_ASSERT(a_enc_req_order, !req_take || !req_word.enc ||
                                  req_word.slot == RING_IDX_W'(slot_t'(enc_req_q)))
  `CFY_FV_ASSERT(a_dec_req_fetched, !req_take || req_word.enc || dec_req_q != seq_q)
  `CFY_FV_ASSERT(a_dec_word_tag, !word_dec || (word_tag == dec_word_q && word_done))
  `CFY_FV_ASSERT(a_enc_word_tag, !beat_take || !beat_addr.enc ||
                                 (word_tag == enc_word_q && word_done))

  // a job with candidates is finished only after its summary
  `CFY_FV_ASSERT(a_dec_word_sum, !word_dec || !word_ok || ok_words_q != sums_q)
  `CFY_FV_ASSERT(a_dec_word_status, !word_dec ||
                                    word_status == JST_ABORTED ||
                                    (word_ok ? word_status inside {JST_OK, JST_LIST_BUS,
                                                                   JST_RESULT_BUS}
                                             : word_status == slot_status_q[word_slot]))

  // HEAD moves exactly once per decode status word response
  `CFY_FV_ASSERT(a_head_resp, dec_head == RING_IDX_W'(slot_t'(dec_done_q)))
  `CFY_FV_ASSERT(a_enc_done_resp, enc_done == (wr_done_valid_i && done_addr.enc))

  // ==========================================================================
  // Reachability
  // ==========================================================================

  `CFY_FV_COVER(c_head_wrap, dec_done_q == TAG_W'(SLOTS + 1))
  `CFY_FV_COVER(c_ok_after_error, word_dec && word_ok && word_status == JST_OK &&
                                  TAG_W'(ok_words_q) != dec_word_q)
  `CFY_FV_COVER(c_aborted, word_dec && word_ok && word_status == JST_ABORTED)
  `CFY_FV_COVER(c_enc_between, beat_take && beat_addr.enc && dec_word_q != seq_q &&
                               dec_word_q != '0)

endmodule
