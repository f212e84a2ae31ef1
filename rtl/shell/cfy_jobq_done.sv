// ============================================================================
// cfy_jobq_done.sv : job completion, status words and abort
// ============================================================================

`include "cfy_assert.svh"

module cfy_jobq_done
  import cfy_pkg::*;
#(
    parameter int unsigned JOBS     = 8,
    parameter int unsigned INFLIGHT = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  ring_cfg_t                  dec_ring_i,
    input  logic      [AXI_ADDR_W-1:0] enc_base_i,
    input  logic      [RING_IDX_W-1:0] dec_fetch_i,
    input  logic      [     TAG_W-1:0] dec_seq_i,
    output logic      [RING_IDX_W-1:0] dec_head_o,

    // decode jobs in fetch order
    input  logic                         job_valid_i,
    output logic                         job_ready_o,
    input  logic        [RING_IDX_W-1:0] job_slot_i,
    input  logic        [     TAG_W-1:0] job_tag_i,
    input  job_status_e                  job_status_i,

    // result summaries of decode jobs with candidates
    input  logic                  sum_valid_i,
    output logic                  sum_ready_o,
    input  logic                  sum_list_error_i,
    input  logic                  sum_result_error_i,
    input  logic [CAND_IDX_W-1:0] sum_first_fail_i,
    input  logic [CAND_CNT_W-1:0] sum_completed_i,

    // encode status words
    input  logic                         enc_valid_i,
    output logic                         enc_ready_o,
    input  logic        [RING_IDX_W-1:0] enc_slot_i,
    input  logic        [     TAG_W-1:0] enc_tag_i,
    input  job_status_e                  enc_status_i,
    output logic                         enc_done_o,

    // abort
    input  logic                  abort_req_valid_i,
    input  logic [RING_IDX_W-1:0] abort_req_index_i,
    output logic [  RING_MAX-1:0] aborted_o,
    output logic                  abort_valid_o,
    output logic [     TAG_W-1:0] abort_tag_o,

    // status word writes with ID 5
    output logic                  wr_req_valid_o,
    input  logic                  wr_req_ready_i,
    output logic [AXI_ADDR_W-1:0] wr_req_addr_o,
    output logic [           8:0] wr_req_beats_o,
    output logic                  wr_valid_o,
    input  logic                  wr_ready_i,
    output logic [AXI_DATA_W-1:0] wr_data_o,
    input  logic                  wr_done_valid_i,
    input  logic                  wr_done_error_i,

    // events
    output logic                  ev_dec_done_o,
    output logic                  ev_enc_done_o,
    output logic                  ev_job_error_o,
    output logic                  ev_list_error_o,
    output logic                  ev_status_error_o,
    output logic                  ev_status_ring_o,
    output logic [RING_IDX_W-1:0] ev_status_index_o,
    output logic                  ev_abort_missed_o
);

  localparam int unsigned JOB_W = RING_IDX_W + TAG_W + 4;
  localparam int unsigned FLIGHT_W = 2 + RING_IDX_W;

  // ==========================================================================
  // Decode jobs awaiting completion
  // ==========================================================================

  logic                             head_valid;
  logic                             head_pop;
  logic        [         JOB_W-1:0] head_data;
  logic        [    RING_IDX_W-1:0] head_slot;
  logic        [         TAG_W-1:0] head_tag;
  job_status_e                      head_status;
  logic        [$clog2(JOBS+1)-1:0] job_count_unused;

  cfy_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOBS)
  ) u_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(job_valid_i),
      .push_ready_o(job_ready_o),
      .push_data_i ({job_slot_i, job_tag_i, job_status_i}),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head_data),
      .count_o     (job_count_unused)
  );

  assign head_slot   = head_data[JOB_W-1-:RING_IDX_W];
  assign head_tag    = head_data[4+:TAG_W];
  assign head_status = job_status_e'(head_data[3:0]);

  // Result summary wait
  logic                       dec_ready;
  job_status_e                dec_status;
  logic                       abort_take;
  logic        [RING_MAX-1:0] aborted_q;

  assign dec_ready = head_valid && (head_status != JST_OK || sum_valid_i);

  always_comb begin
    if (aborted_o[head_slot]) dec_status = JST_ABORTED;
    else if (head_status != JST_OK) dec_status = head_status;
    else if (sum_list_error_i) dec_status = JST_LIST_BUS;
    else if (sum_result_error_i) dec_status = JST_RESULT_BUS;
    else dec_status = JST_OK;
  end

  // ==========================================================================
  // Status word send
  // ==========================================================================

  logic [           1:0] arb_req;
  logic [           1:0] arb_gnt;
  logic                  arb_idx;
  logic                  flight_ready;
  logic                  send_ready;
  logic                  send;
  logic                  dec_send;
  logic                  enc_send;
  logic                  beat_full_q;
  logic [AXI_DATA_W-1:0] beat_q;
  logic                  req_full_q;
  logic [AXI_ADDR_W-1:0] req_addr_q;

  assign send_ready  = flight_ready && !req_full_q && !beat_full_q;
  assign arb_req     = {enc_valid_i, dec_ready} & {2{send_ready}};
  assign send        = |arb_gnt;
  assign dec_send    = arb_gnt[0];
  assign enc_send    = arb_gnt[1];
  assign head_pop    = dec_send;
  assign sum_ready_o = dec_send && head_status == JST_OK;
  assign enc_ready_o = enc_send;

  cfy_rr_arb #(
      .N(2)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arb_req),
      .accept_i (send),
      .gnt_o    (arb_gnt),
      .gnt_idx_o(arb_idx)
  );

  logic        [RING_IDX_W-1:0] send_slot;
  logic        [AXI_ADDR_W-1:0] send_base;
  job_status_e                  send_status;
  logic        [     TAG_W-1:0] send_tag;
  logic        [CAND_IDX_W-1:0] send_first_fail;
  logic        [CAND_CNT_W-1:0] send_completed;
  logic                         send_fetch_error;

  always_comb begin
    if (arb_idx) begin
      send_slot        = enc_slot_i;
      send_base        = enc_base_i;
      send_status      = enc_status_i;
      send_tag         = enc_tag_i;
      send_first_fail  = '0;
      send_completed   = '0;
      send_fetch_error = 1'b0;
    end else begin
      send_slot = head_slot;
      send_base = dec_ring_i.base;
      send_status = dec_status;
      send_tag = head_tag;
      send_first_fail = (head_status == JST_OK) ? sum_first_fail_i : '0;
      send_completed = (head_status == JST_OK) ? sum_completed_i : '0;
      send_fetch_error = head_status inside {JST_DESC_FORMAT, JST_DESC_BUS} ||
                         (head_status == JST_OK && sum_list_error_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_full_q  <= 1'b0;
      req_addr_q  <= '0;
      beat_full_q <= 1'b0;
    end else begin
      if (req_full_q && wr_req_ready_i) req_full_q <= 1'b0;
      if (beat_full_q && wr_ready_i) beat_full_q <= 1'b0;
      if (send) begin
        req_full_q  <= 1'b1;
        req_addr_q  <= send_base + AXI_ADDR_W'({send_slot, 6'(STATUS_WORD_OFS)});
        beat_full_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      beat_q        <= '0;
      beat_q[3:0]   <= send_status;
      beat_q[4]     <= 1'b1;
      beat_q[13:8]  <= send_first_fail;
      beat_q[23:16] <= send_tag;
      beat_q[38:32] <= send_completed;
    end
  end

  assign wr_req_valid_o = req_full_q;
  assign wr_req_addr_o  = req_addr_q;
  assign wr_req_beats_o = 9'd1;
  assign wr_valid_o     = beat_full_q;
  assign wr_data_o      = beat_q;

  // ==========================================================================
  // Status word responses
  // ==========================================================================

  logic                          flight_valid;
  logic [          FLIGHT_W-1:0] flight_head;
  logic                          fl_ring;
  logic                          fl_error;
  logic [        RING_IDX_W-1:0] fl_slot;
  logic [$clog2(INFLIGHT+1)-1:0] flight_count_unused;

  cfy_fifo #(
      .WIDTH(FLIGHT_W),
      .DEPTH(INFLIGHT)
  ) u_flight (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(send),
      .push_ready_o(flight_ready),
      .push_data_i ({arb_idx, send_status != JST_OK, send_slot}),
      .pop_valid_o (flight_valid),
      .pop_ready_i (wr_done_valid_i),
      .pop_data_o  (flight_head),
      .count_o     (flight_count_unused)
  );

  assign {fl_ring, fl_error, fl_slot} = flight_head;

  logic [RING_IDX_W-1:0] head_q;
  logic [RING_IDX_W-1:0] dec_mask;
  logic                  dec_complete;
  logic [  RING_MAX-1:0] final_q;

  assign dec_mask     = RING_IDX_W'((1 << dec_ring_i.size_log2) - 1);
  assign dec_complete = wr_done_valid_i && !fl_ring;

  // held below the slot count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (dec_complete) begin
      head_q <= (head_q + 1'b1) & dec_mask;
    end else begin
      head_q <= head_q & dec_mask;
    end
  end

  assign dec_head_o = head_q & dec_mask;
  assign enc_done_o = wr_done_valid_i && fl_ring;

  // ==========================================================================
  // Abort
  // ==========================================================================

  // A job is final from the cycle its status word is sent, so an abort
  // that meets its completion is reported as missed.
  logic [RING_IDX_W-1:0] abort_rel;
  logic [RING_IDX_W-1:0] queued_rel;
  logic [RING_IDX_W-1:0] fetched_rel;
  logic [RING_IDX_W-1:0] abort_age;
  logic                  enable_unused;
  logic                  abort_queued;
  logic                  abort_fetched;
  logic                  abort_final;
  logic                  abort_q;
  logic [     TAG_W-1:0] abort_tag_q;
  logic                  missed_q;

  assign abort_rel = (abort_req_index_i - head_q) & dec_mask;
  assign queued_rel = (dec_ring_i.tail - head_q) & dec_mask;
  assign fetched_rel = (dec_fetch_i - head_q) & dec_mask;
  assign abort_queued = (abort_req_index_i & ~dec_mask) == '0 && abort_rel < queued_rel;
  assign abort_fetched = abort_rel < fetched_rel;
  assign abort_age = (dec_fetch_i - abort_req_index_i) & dec_mask;
  assign enable_unused = dec_ring_i.enable;
  assign abort_final = final_q[abort_req_index_i] || (dec_send && head_slot == abort_req_index_i);
  assign abort_take = abort_req_valid_i && abort_queued && !abort_final;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q   <= '0;
      final_q     <= '0;
      abort_q     <= 1'b0;
      abort_tag_q <= '0;
      missed_q    <= 1'b0;
    end else begin
      if (dec_send) final_q[head_slot] <= 1'b1;
      if (dec_complete) begin
        final_q[fl_slot]   <= 1'b0;
        aborted_q[fl_slot] <= 1'b0;
      end
      if (abort_take) aborted_q[abort_req_index_i] <= 1'b1;
      abort_q  <= abort_take && abort_fetched;
      missed_q <= abort_req_valid_i && !abort_take;
      if (abort_take) begin
        abort_tag_q <= dec_seq_i - TAG_W'(abort_age);
      end
    end
  end

  always_comb begin
    aborted_o = aborted_q;
    if (abort_take) aborted_o[abort_req_index_i] = 1'b1;
  end

  assign abort_valid_o = abort_q;
  assign abort_tag_o   = abort_tag_q;

  // ==========================================================================
  // Events
  // ==========================================================================

  logic                  ev_dec_q;
  logic                  ev_enc_q;
  logic                  ev_err_q;
  logic                  ev_list_q;
  logic                  ev_stat_q;
  logic                  ev_ring_q;
  logic [RING_IDX_W-1:0] ev_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_dec_q   <= 1'b0;
      ev_enc_q   <= 1'b0;
      ev_err_q   <= 1'b0;
      ev_list_q  <= 1'b0;
      ev_stat_q  <= 1'b0;
      ev_ring_q  <= 1'b0;
      ev_index_q <= '0;
    end else begin
      ev_dec_q  <= dec_complete;
      ev_enc_q  <= wr_done_valid_i && fl_ring;
      ev_err_q  <= wr_done_valid_i && fl_error;
      ev_list_q <= dec_send && send_fetch_error;
      ev_stat_q <= wr_done_valid_i && wr_done_error_i;
      if (wr_done_valid_i) begin
        ev_ring_q  <= fl_ring;
        ev_index_q <= fl_slot;
      end
    end
  end

  assign ev_dec_done_o     = ev_dec_q;
  assign ev_enc_done_o     = ev_enc_q;
  assign ev_job_error_o    = ev_err_q;
  assign ev_list_error_o   = ev_list_q;
  assign ev_status_error_o = ev_stat_q;
  assign ev_status_ring_o  = ev_ring_q;
  assign ev_status_index_o = ev_index_q;
  assign ev_abort_missed_o = missed_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `CFY_ASSERT_NEVER(a_done_unexpected, wr_done_valid_i && !flight_valid)
  `CFY_ASSERT_NEVER(a_complete_order, dec_complete && fl_slot != head_q)
  `CFY_ASSERT_NEVER(a_final_aborted, abort_take && final_q[abort_req_index_i])
  `CFY_ASSERT_STABLE_HS(a_req_hs, wr_req_valid_o, wr_req_ready_i, {wr_req_addr_o, wr_req_beats_o})
  `CFY_ASSERT(a_head_range, $stable(dec_ring_i.size_log2) |-> (head_q & ~dec_mask) == '0)
  `CFY_ASSERT_NEVER(a_stat_outside, dec_send && (head_slot & ~dec_mask) != '0)
  `CFY_ASSERT_KNOWN(a_ctrl_known, {job_ready_o, wr_req_valid_o, wr_valid_o, abort_valid_o,
                                   ev_dec_done_o, ev_enc_done_o})

endmodule
