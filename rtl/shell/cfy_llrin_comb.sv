// ============================================================================
// cfy_llrin_comb.sv : finish stage, combining write-back and ordering
// ============================================================================

`include "cfy_assert.svh"

module cfy_llrin_comb
  import cfy_pkg::*;
#(
    parameter  int unsigned PREP_SLOTS  = 2,
    localparam int unsigned COMB_LANES  = AXI_DATA_W / (8 * COMB_ENTRY_BYTES),
    localparam int unsigned COMB_BEATS  = NMAX / COMB_LANES,
    localparam int unsigned COMB_BEAT_W = $clog2(COMB_BEATS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             abort_valid_i,
    input logic [TAG_W-1:0] abort_tag_i,

    // Prepared candidates, checked against the pending write-backs
    input  logic                                       head_valid_i,
    input  cand_token_t [PREP_SLOTS-1:0]               slot_tok_i,
    input  logic        [PREP_SLOTS-1:0][AXI_ADDR_W:0] slot_end_i,
    output logic        [PREP_SLOTS-1:0]               slot_overlap_o,
    input  logic                                       comb_rd_req_valid_i,

    // Receive stage and its hand-over
    input  logic                        recv_valid_i,
    input  cand_token_t                 recv_i,
    input  logic         [AXI_ADDR_W:0] recv_end_i,
    input  logic                        recv_hand_i,
    input  cand_status_e                recv_status_i,
    input  logic                        recv_aborted_i,
    input  logic                        recv_has_bank_i,
    input  logic                        recv_bank_i,
    output logic                        done_valid_o,

    // Bank held and released by the finish stage
    output logic done_held_o,
    output logic done_bank_o,
    output logic release_o,

    // Updates still in flight, by bank
    input logic [1:0] pipe_busy_i,

    // Write-back read of the finished bank
    output logic                   wb_active_o,
    output logic                   wb_bank_o,
    output logic [COMB_BEAT_W-1:0] wb_beat_o,
    input  logic [ AXI_DATA_W-1:0] wb_data_i,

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
    output bank_token_t bank_o
);

  typedef enum logic [2:0] {
    D_FLUSH,
    D_WB_REQ,
    D_WB_READ,
    D_WB_RESP,
    D_EMIT
  } done_e;

  function automatic logic [COMB_BEAT_W:0] comb_beat_count(logic [N_LOG2_W-1:0] n_log2);
    return (COMB_BEAT_W + 1)'(((POS_W + 1)'(1) << n_log2) >> $clog2(COMB_LANES));
  endfunction

  // ==========================================================================
  // Finish stage
  // ==========================================================================

  logic                           done_valid_q;
  done_e                          done_state_q;
  cand_token_t                    done_q;
  logic         [   AXI_ADDR_W:0] done_end_q;
  cand_status_e                   done_status_q;
  logic                           done_abort_q;
  logic                           done_has_bank_q;
  logic                           done_bank_q;
  logic                           comb_updated_q;
  logic         [COMB_BEAT_W-1:0] wb_beat_q;
  logic                           wb_done_q;
  logic                           wb_error_q;
  logic                           done_aborted;
  logic                           done_flushed;
  logic         [  COMB_BEAT_W:0] wb_beats;
  logic                           wb_last_read;
  logic                           wb_push_ready;
  logic                           out_ready;

  assign done_aborted = done_abort_q || (abort_valid_i && abort_tag_i == done_q.tag);
  assign done_flushed = !done_has_bank_q || !pipe_busy_i[done_bank_q];
  assign wb_beats     = comb_beat_count(done_q.n_log2);
  assign wb_last_read = wb_beat_q == COMB_BEAT_W'(wb_beats - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q    <= 1'b0;
      done_state_q    <= D_FLUSH;
      done_status_q   <= CST_CRC_PASS;
      done_abort_q    <= 1'b0;
      done_has_bank_q <= 1'b0;
      done_bank_q     <= 1'b0;
      comb_updated_q  <= 1'b0;
      wb_beat_q       <= '0;
      wb_done_q       <= 1'b0;
      wb_error_q      <= 1'b0;
    end else begin
      if (done_aborted) done_abort_q <= 1'b1;
      if (comb_wr_done_valid_i) begin
        wb_done_q  <= 1'b1;
        wb_error_q <= wb_error_q || comb_wr_done_error_i;
      end

      if (recv_hand_i) begin
        done_valid_q    <= 1'b1;
        done_state_q    <= D_FLUSH;
        done_status_q   <= recv_status_i;
        done_abort_q    <= recv_aborted_i;
        done_has_bank_q <= recv_has_bank_i;
        done_bank_q     <= recv_bank_i;
        comb_updated_q  <= 1'b0;
      end else if (done_valid_q) begin
        case (done_state_q)
          D_FLUSH: begin
            if (done_flushed) begin
              if (done_aborted) begin
                done_status_q <= CST_ABORTED;
                done_state_q  <= D_EMIT;
              end else if (done_status_q == CST_CRC_PASS && done_q.comb_write) begin
                done_state_q <= D_WB_REQ;
              end else begin
                done_state_q <= D_EMIT;
              end
            end
          end

          // Once the request is out the write-back always completes.
          D_WB_REQ: begin
            wb_beat_q  <= '0;
            wb_done_q  <= 1'b0;
            wb_error_q <= 1'b0;
            if (comb_wr_req_ready_i) done_state_q <= D_WB_READ;
          end

          D_WB_READ: begin
            if (wb_push_ready) begin
              wb_beat_q <= wb_beat_q + 1'b1;
              if (wb_last_read) done_state_q <= D_WB_RESP;
            end
          end

          D_WB_RESP: begin
            if (wb_done_q) begin
              comb_updated_q <= !wb_error_q;
              if (done_aborted && !wb_error_q) done_status_q <= CST_ABORTED;
              else if (wb_error_q) done_status_q <= CST_BUS_ERROR;
              done_state_q <= D_EMIT;
            end
          end

          D_EMIT: begin
            if (out_ready) done_valid_q <= 1'b0;
          end

          default: done_state_q <= D_EMIT;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (recv_hand_i) begin
      done_q     <= recv_i;
      done_end_q <= recv_end_i;
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_held_o = done_valid_q && done_has_bank_q;
  assign done_bank_o = done_bank_q;
  assign release_o    = done_valid_q && done_state_q == D_EMIT && out_ready && done_has_bank_q &&
                        done_status_q != CST_CRC_PASS;

  // ==========================================================================
  // Pending write-backs
  // ==========================================================================

  // A write-back is pending from the cycle its candidate is prepared until
  // its response, and only the head prepare slot and the receive and finish
  // stages can hold one for a later candidate. Every prepared buffer is
  // compared with the ranges ahead of it at once.
  localparam int unsigned WB_PEND = 3;

  logic [   WB_PEND-1:0]               wb_pend_valid;
  logic [   WB_PEND-1:0][AXI_ADDR_W:0] wb_pend_base;
  logic [   WB_PEND-1:0][AXI_ADDR_W:0] wb_pend_end;
  logic [PREP_SLOTS-1:0][ WB_PEND-1:0] wb_pend_hit;

  assign wb_pend_valid[0] = done_valid_q && done_q.comb_write && done_state_q != D_EMIT;
  assign wb_pend_base[0]  = (AXI_ADDR_W + 1)'(done_q.comb_addr);
  assign wb_pend_end[0]   = done_end_q;
  assign wb_pend_valid[1] = recv_valid_i && recv_i.comb_write;
  assign wb_pend_base[1]  = (AXI_ADDR_W + 1)'(recv_i.comb_addr);
  assign wb_pend_end[1]   = recv_end_i;
  assign wb_pend_valid[2] = head_valid_i && slot_tok_i[0].comb_write;
  assign wb_pend_base[2]  = (AXI_ADDR_W + 1)'(slot_tok_i[0].comb_addr);
  assign wb_pend_end[2]   = slot_end_i[0];

  // Slot s is compared with the finish and receive stages and the slots
  // ahead of it.
  for (genvar s = 0; s < PREP_SLOTS; s++) begin : g_wb_slot
    for (genvar i = 0; i < WB_PEND; i++) begin : g_wb_pend
      if (i < 2 + s) begin : g_ahead
        assign wb_pend_hit[s][i] = wb_pend_valid[i] &&
                                   (AXI_ADDR_W + 1)'(slot_tok_i[s].comb_addr) < wb_pend_end[i] &&
                                   wb_pend_base[i] < slot_end_i[s];
      end else begin : g_behind
        assign wb_pend_hit[s][i] = 1'b0;
      end
    end
    assign slot_overlap_o[s] = |wb_pend_hit[s];
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================

  logic        [1:0] out_count;
  bank_token_t       out_token;

  // Only the fields that cfy_seq reads are queued. The map, rate-recovery and
  // combining fields end here.
  always_comb begin
    out_token              = '0;
    out_token.cand.tag     = done_q.tag;
    out_token.cand.index   = done_q.index;
    out_token.cand.status  = done_status_q;
    out_token.cand.job     = done_q.job;
    out_token.cand.n_log2  = done_q.n_log2;
    out_token.cand.k       = done_q.k;
    out_token.cand.id      = done_q.id;
    out_token.bank         = (done_status_q == CST_CRC_PASS) ? done_bank_q : 1'b0;
    out_token.comb_updated = comb_updated_q;
  end

  logic unused_done_fields;
  assign unused_done_fields = ^{done_q.status, done_q.first, done_q.last, done_q.e, done_q.mode,
                                done_q.llr_shift, done_q.comb_read, done_q.map};

  // Fill level, for a cover point only
  logic unused_out_count;
  assign unused_out_count = ^out_count;

  cfy_fifo #(
      .DEPTH(2),
      .T    (bank_token_t)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(done_valid_q && done_state_q == D_EMIT),
      .push_ready_o(out_ready),
      .push_data_i (out_token),
      .pop_valid_o (bank_valid_o),
      .pop_ready_i (bank_ready_i),
      .pop_data_o  (bank_o),
      .count_o     (out_count)
  );

  // ==========================================================================
  // Write-back
  // ==========================================================================

  // The bank rows are read into a short queue, so that the write data leaves
  // from a register rather than from the lane arrays.
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } wb_beat_t;

  wb_beat_t       wb_push;
  wb_beat_t       wb_pop;
  logic     [1:0] wb_count;
  logic           wb_push_valid;

  assign wb_push_valid = done_valid_q && done_state_q == D_WB_READ;
  assign wb_push.data  = wb_data_i;
  assign wb_push.last  = wb_last_read;

  cfy_fifo #(
      .DEPTH        (2),
      .T            (wb_beat_t),
      .CHECK_PUSH_HS(1'b0)
  ) u_wb_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(wb_push_valid),
      .push_ready_o(wb_push_ready),
      .push_data_i (wb_push),
      .pop_valid_o (comb_wr_valid_o),
      .pop_ready_i (comb_wr_ready_i),
      .pop_data_o  (wb_pop),
      .count_o     (wb_count)
  );

  logic unused_wb_count;
  assign unused_wb_count     = ^wb_count;

  assign comb_wr_req_valid_o = done_valid_q && done_state_q == D_WB_REQ;
  assign comb_wr_req_addr_o  = done_q.comb_addr;
  assign comb_wr_req_beats_o = 8'(wb_beats);
  assign comb_wr_data_o      = wb_pop.data;
  assign comb_wr_last_o      = wb_pop.last;
  assign wb_active_o         = wb_push_valid;
  assign wb_bank_o           = done_bank_q;
  assign wb_beat_o           = wb_beat_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ASSERT_STABLE_HS(a_comb_wr_req_hs, comb_wr_req_valid_o, comb_wr_req_ready_i, {
                        comb_wr_req_addr_o, comb_wr_req_beats_o})
  `CFY_ASSERT_STABLE_HS(a_comb_wr_hs, comb_wr_valid_o, comb_wr_ready_i, {comb_wr_data_o,
                                                                         comb_wr_last_o})
  `CFY_ASSERT_NEVER(a_hand_busy, recv_hand_i && done_valid_q)
  `CFY_ASSERT_NEVER(
      a_wb_done_stray,
      comb_wr_done_valid_i && !(done_valid_q && done_state_q inside {D_WB_READ, D_WB_RESP}))
  `CFY_ASSERT(
      a_ok_has_bank,
      done_valid_q && done_state_q == D_EMIT && done_status_q == CST_CRC_PASS |-> done_has_bank_q)
  `CFY_ASSERT_KNOWN(a_ctrl_known, {done_valid_q, bank_valid_o})
  `CFY_ASSERT_KNOWN(a_wr_known, {comb_wr_req_valid_o, comb_wr_valid_o})
  `CFY_COVER(c_out_queue_full, out_count == 2'd2)
  `CFY_COVER(c_read_beside_wb, comb_rd_req_valid_i && (|wb_pend_valid))

endmodule
