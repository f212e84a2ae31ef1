// ============================================================================
// cfy_jobq_done_chk.sv : status word order checker of cfy_jobq_done
// ============================================================================

`include "cfy_assert.svh"

module cfy_jobq_done_chk
  import cfy_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic        [ AXI_ADDR_W-1:0] dec_base_i,
    input logic        [RING_SIZE_W-1:0] dec_size_log2_i,
    input logic        [ AXI_ADDR_W-1:0] enc_base_i,
    input logic        [ RING_IDX_W-1:0] dec_head_o,
    input logic                          job_valid_i,
    input logic                          job_ready_o,
    input logic        [ RING_IDX_W-1:0] job_slot_i,
    input logic        [      TAG_W-1:0] job_tag_i,
    input job_status_e                   job_status_i,
    input logic                          sum_valid_i,
    input logic                          sum_ready_o,
    input logic                          enc_valid_i,
    input logic                          enc_ready_o,
    input logic        [ RING_IDX_W-1:0] enc_slot_i,
    input logic        [      TAG_W-1:0] enc_tag_i,
    input job_status_e                   enc_status_i,
    input logic                          enc_done_o,
    input logic                          wr_req_valid_o,
    input logic                          wr_req_ready_i,
    input logic        [ AXI_ADDR_W-1:0] wr_req_addr_o,
    input logic        [            8:0] wr_req_beats_o,
    input logic                          wr_valid_o,
    input logic                          wr_ready_i,
    input logic        [ AXI_DATA_W-1:0] wr_data_o,
    input logic                          wr_done_valid_i
);

  localparam int unsigned DEPTH = 64;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = 16;

  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    logic                  enc;
    logic [RING_IDX_W-1:0] slot;
    logic [TAG_W-1:0]      tag;
    job_status_e           status;
  } word_t;

  // ==========================================================================
  // Jobs in the order they were handed over
  // ==========================================================================

  word_t  dec_jobs_q[DEPTH];
  word_t  enc_jobs_q[DEPTH];
  count_t dec_in_q;
  count_t dec_out_q;
  count_t enc_in_q;
  count_t enc_out_q;
  word_t  dec_next;
  word_t  enc_next;
  logic   job_take;
  logic   enc_take;

  assign job_take = job_valid_i && job_ready_o;
  assign enc_take = enc_valid_i && enc_ready_o;
  assign dec_next = dec_jobs_q[dec_out_q[INDEX_W-1:0]];
  assign enc_next = enc_jobs_q[enc_out_q[INDEX_W-1:0]];

  always_ff @(posedge clk_i) begin
    if (job_take) dec_jobs_q[dec_in_q[INDEX_W-1:0]] <= '{1'b0, job_slot_i, job_tag_i, job_status_i};
    if (enc_take) enc_jobs_q[enc_in_q[INDEX_W-1:0]] <= '{1'b1, enc_slot_i, enc_tag_i, enc_status_i};
  end

  // ==========================================================================
  // Status words, classified by request address
  // ==========================================================================

  logic   [AXI_ADDR_W-1:0] dec_addr;
  logic   [AXI_ADDR_W-1:0] enc_addr;
  logic                    req_take;
  logic                    req_dec;
  logic                    req_enc;
  word_t                   req_word;
  word_t                   words_q           [DEPTH];
  count_t                  req_count_q;
  count_t                  beat_count_q;
  count_t                  resp_count_q;
  logic   [RING_IDX_W-1:0] head_ref_q;
  count_t                  ok_words_q;
  count_t                  sums_q;
  count_t                  ok_jobs_q;
  logic                    beat_take;
  logic                    beat_early_q;
  logic   [AXI_DATA_W-1:0] beat_early_data_q;
  logic                    beat_check;
  // Only some fields of these are checked
  // verilator lint_off UNUSEDSIGNAL
  word_t                   beat_word;
  logic   [AXI_DATA_W-1:0] beat_data;
  word_t                   resp_word;
  // verilator lint_on UNUSEDSIGNAL
  logic   [RING_IDX_W-1:0] dec_mask;

  assign dec_addr  = dec_base_i + AXI_ADDR_W'({dec_next.slot, 6'(STATUS_WORD_OFS)});
  assign enc_addr  = enc_base_i + AXI_ADDR_W'({enc_next.slot, 6'(STATUS_WORD_OFS)});
  assign req_take  = wr_req_valid_o && wr_req_ready_i;
  assign req_dec   = dec_out_q != dec_in_q && wr_req_addr_o == dec_addr;
  assign req_enc   = !req_dec && enc_out_q != enc_in_q && wr_req_addr_o == enc_addr;
  assign req_word  = req_dec ? dec_next : enc_next;
  assign beat_take = wr_valid_o && wr_ready_i;
  assign resp_word = words_q[resp_count_q[INDEX_W-1:0]];
  assign dec_mask  = RING_IDX_W'((1 << dec_size_log2_i) - 1);

  // A beat may be taken before its request. It is then checked when the
  // request names its word.
  always_comb begin
    beat_check = 1'b0;
    beat_word  = words_q[beat_count_q[INDEX_W-1:0]];
    beat_data  = wr_data_o;
    if (beat_count_q != req_count_q) begin
      beat_check = beat_take;
    end else if (req_take) begin
      beat_check = beat_take || beat_early_q;
      beat_word  = req_word;
      if (beat_early_q) beat_data = beat_early_data_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_in_q          <= '0;
      dec_out_q         <= '0;
      enc_in_q          <= '0;
      enc_out_q         <= '0;
      req_count_q       <= '0;
      beat_count_q      <= '0;
      resp_count_q      <= '0;
      head_ref_q        <= '0;
      ok_words_q        <= '0;
      sums_q            <= '0;
      ok_jobs_q         <= '0;
      beat_early_q      <= 1'b0;
      beat_early_data_q <= '0;
    end else begin
      if (job_take) dec_in_q <= dec_in_q + 1'b1;
      if (enc_take) enc_in_q <= enc_in_q + 1'b1;
      if (job_take && job_status_i == JST_OK) ok_jobs_q <= ok_jobs_q + 1'b1;
      if (sum_valid_i && sum_ready_o) sums_q <= sums_q + 1'b1;

      if (req_take) begin
        req_count_q <= req_count_q + 1'b1;
        if (req_dec) begin
          dec_out_q <= dec_out_q + 1'b1;
          if (dec_next.status == JST_OK) ok_words_q <= ok_words_q + 1'b1;
        end else begin
          enc_out_q <= enc_out_q + 1'b1;
        end
      end

      if (beat_take) beat_count_q <= beat_count_q + 1'b1;
      if (beat_take && beat_count_q == req_count_q && !req_take) begin
        beat_early_q      <= 1'b1;
        beat_early_data_q <= wr_data_o;
      end else if (req_take) begin
        beat_early_q <= 1'b0;
      end

      // completions modulo the slot count, reduced again by a SIZE write
      head_ref_q <= head_ref_q & dec_mask;
      if (wr_done_valid_i) begin
        resp_count_q <= resp_count_q + 1'b1;
        if (!resp_word.enc) head_ref_q <= (head_ref_q + 1'b1) & dec_mask;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_take) words_q[req_count_q[INDEX_W-1:0]] <= req_word;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic                    beat_done;
  logic        [TAG_W-1:0] beat_tag;
  job_status_e             beat_status;
  logic                    beat_status_ok;

  assign beat_done   = beat_data[4];
  assign beat_tag    = beat_data[23:16];
  assign beat_status = job_status_e'(beat_data[3:0]);

  always_comb begin
    if (beat_word.enc) begin
      beat_status_ok = beat_status == beat_word.status;
    end else if (beat_status == JST_ABORTED) begin
      beat_status_ok = 1'b1;
    end else if (beat_word.status == JST_OK) begin
      beat_status_ok = beat_status inside {JST_OK, JST_LIST_BUS, JST_RESULT_BUS};
    end else begin
      beat_status_ok = beat_status == beat_word.status;
    end
  end

  // status words in ring order, one beat each, never ahead of their job
  `CFY_ASSERT(a_req_beats, req_take |-> wr_req_beats_o == 9'd1)
  `CFY_ASSERT(a_req_order, req_take |-> req_dec || req_enc)
  `CFY_ASSERT(a_word_tag, beat_check |-> beat_done && beat_tag == beat_word.tag)
  `CFY_ASSERT(a_word_status, beat_check |-> beat_status_ok)

  // a job with candidates is finished only after its summary
  `CFY_ASSERT(a_word_sum, req_take && req_dec && dec_next.status == JST_OK |-> sums_q > ok_words_q)
  `CFY_ASSERT(a_sum_after_job, sum_valid_i && sum_ready_o |-> ok_jobs_q > sums_q)

  // HEAD moves exactly once per decode status word response
  `CFY_ASSERT(a_head_resp, dec_head_o == (head_ref_q & dec_mask))
  `CFY_ASSERT(a_resp_after_req, wr_done_valid_i |-> resp_count_q != req_count_q)
  `CFY_ASSERT(a_enc_done_resp, enc_done_o == (wr_done_valid_i && resp_word.enc))

endmodule
