// ============================================================================
// cfy_llrin_frame.sv : packet framing, bank ownership and combining reads
// ============================================================================

`include "cfy_assert.svh"

module cfy_llrin_frame
  import cfy_pkg::*;
#(
    localparam int unsigned BANK_LANES  = LLR_PER_BEAT,
    localparam int unsigned ROWS        = NMAX / BANK_LANES,
    localparam int unsigned ROW_W       = $clog2(ROWS),
    localparam int unsigned CB_W        = POS_W + 1,
    localparam int unsigned COMB_LANES  = AXI_DATA_W / (8 * COMB_ENTRY_BYTES),
    localparam int unsigned COMB_BEATS  = NMAX / COMB_LANES,
    localparam int unsigned COMB_BEAT_W = $clog2(COMB_BEATS)
) (
    input logic clk_i,
    input logic rst_ni,

    // LLR beats after the input skid
    input  logic                   beat_valid_i,
    output logic                   beat_ready_o,
    input  logic                   beat_last_i,
    input  logic [LLR_TUSER_W-1:0] beat_user_i,

    input  logic        cand_valid_i,
    output logic        cand_ready_o,
    input  cand_token_t cand_i,

    input logic             abort_valid_i,
    input logic [TAG_W-1:0] abort_tag_i,

    // Beats to rate recovery
    output logic                           route_valid_o,
    input  logic                           route_ready_i,
    output logic          [BANK_LANES-1:0] route_keep_o,
    output logic          [      CB_W-1:0] route_k0_o,
    output logic                           route_bank_o,
    output logic          [  N_LOG2_W-1:0] cfg_n_log2_o,
    output subblock_map_t                  cfg_map_o,

    // Updates still in flight, by bank
    input logic [1:0] pipe_busy_i,

    // Bank state
    output logic [1:0]              bank_clear_o,
    output logic [1:0]              bank_loaded_o,
    output logic [1:0][SHIFT_W-1:0] bank_shift_o,
    output logic [1:0]              bank_shorten_o,

    // Combining load into a bank ahead of its packet
    output logic                  load_bank_o,
    output logic [BANK_LANES-1:0] load_valid_o,
    output logic [     ROW_W-1:0] load_row_o,
    output acc_t [BANK_LANES-1:0] load_acc_o,

    // Write-back read of a received bank
    output logic                   wb_active_o,
    output logic                   wb_bank_o,
    output logic [COMB_BEAT_W-1:0] wb_beat_o,
    input  logic [ AXI_DATA_W-1:0] wb_data_i,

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

    input logic bank_release_i,
    input logic bank_release_id_i
);

  // Combining read of the prepared candidate: the body ahead of the bank,
  // then the tail once the bank is held, or the rest of the body dropped
  // after an abort
  typedef enum logic [2:0] {
    P_DONE,
    P_WAIT,
    P_REQ,
    P_HOLD,
    P_LOAD,
    P_DRAIN
  } prep_e;

  // Receive states
  typedef enum logic [0:0] {
    R_RECV,
    R_HAND
  } recv_e;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic tag_is_older(logic [TAG_W-1:0] tag, logic [TAG_W-1:0] ref_tag);
    logic [TAG_W-1:0] diff;
    diff = tag - ref_tag;
    return diff[TAG_W-1];
  endfunction

  function automatic logic [COMB_BEAT_W:0] comb_beat_count(logic [N_LOG2_W-1:0] n_log2);
    return (COMB_BEAT_W + 1)'(((POS_W + 1)'(1) << n_log2) >> $clog2(COMB_LANES));
  endfunction

  // Beats of a buffer read only once its bank is held, and those ahead
  localparam int unsigned COMB_TAIL = 4;
  localparam int unsigned COMB_TAIL_BYTES = COMB_TAIL * AXI_DATA_W / 8;

  function automatic logic [COMB_BEAT_W:0] comb_body_count(logic [N_LOG2_W-1:0] n_log2);
    return comb_beat_count(n_log2) - (COMB_BEAT_W + 1)'(COMB_TAIL);
  endfunction

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // ==========================================================================
  // Bank choice
  // ==========================================================================

  logic [1:0] bank_busy_q;
  logic       next_bank_q;
  logic [1:0] bank_loaded_q;
  logic       bank_free;
  logic       bank_pick;
  logic       alloc;
  logic       release_own;

  logic [1:0] bank_freed;
  logic [1:0] bank_busy_now;

  // A bank released in this cycle can be taken in the same cycle.
  assign bank_busy_now = bank_busy_q & ~bank_freed;
  assign bank_free     = !(&bank_busy_now);
  assign bank_pick     = bank_busy_now[next_bank_q] ? !next_bank_q : next_bank_q;

  // ==========================================================================
  // Prepare stage
  // ==========================================================================

  // Two candidates can be prepared, so that a bank freed while the next
  // candidate is still loading goes to the one after it. Combining reads are
  // requested in list order as soon as a token is taken, ahead of the bank,
  // and their data returns in the same order. The last COMB_TAIL beats of a
  // buffer are requested apart, once the bank is held, so that the read
  // engine never holds more than the beats passing through it when the
  // buffer's last beat arrives. The next buffer is requested after them.
  // No part is requested once the candidate's abort is seen. A body already
  // requested is then taken to its last beat and dropped, and the next
  // buffer may be requested at once.
  localparam int unsigned PREP_SLOTS = 2;

  typedef struct packed {
    logic         valid;
    prep_e        state;
    cand_status_e status;
    logic         aborted;
    logic         need_bank;
    logic         has_bank;
    logic         bank;
  } prep_slot_t;

  prep_slot_t   [ PREP_SLOTS-1:0]                  slot_q;
  prep_slot_t   [ PREP_SLOTS-1:0]                  slot_d;
  cand_token_t  [ PREP_SLOTS-1:0]                  slot_tok_q;
  logic         [ PREP_SLOTS-1:0][   AXI_ADDR_W:0] slot_end_q;
  logic         [ PREP_SLOTS-1:0]                  slot_aborted;
  logic         [ PREP_SLOTS-1:0]                  slot_overlap;
  logic         [ PREP_SLOTS-1:0]                  slot_turn;
  logic         [ PREP_SLOTS-1:0]                  slot_wants_bank;
  logic         [ PREP_SLOTS-1:0]                  slot_body;
  logic         [ PREP_SLOTS-1:0]                  slot_tail_ready;
  logic         [ PREP_SLOTS-1:0][COMB_BEAT_W-1:0] slot_body_count;
  logic         [ PREP_SLOTS-1:0]                  slot_body_taken;
  logic         [ PREP_SLOTS-1:0]                  slot_reading;

  logic                                            prep_valid_q;
  cand_token_t                                     prep_q;
  cand_status_e                                    prep_status;
  logic                                            prep_load_last;
  logic                                            prep_has_bank_q;
  logic                                            prep_bank_q;
  logic         [   AXI_ADDR_W:0]                  prep_end_q;
  logic         [COMB_BEAT_W-1:0]                  load_beat_q;
  logic                                            load_error_q;
  logic                                            pend_abort_q;
  logic                                            cand_abort_q;
  logic         [      TAG_W-1:0]                  pend_abort_tag_q;

  logic                                            cand_take;
  logic                                            cand_slot;
  logic                                            cand_aborted;
  logic                                            cand_ok;
  logic                                            prep_aborted;
  logic                                            prep_ready;
  logic                                            recv_take;
  logic                                            alloc_slot;
  logic                                            req_slot;
  logic                                            rd_slot;
  logic                                            rd_active;
  logic                                            rd_beat;
  logic                                            load_beat;
  logic         [  COMB_BEAT_W:0]                  load_beats;
  logic         [  COMB_BEAT_W:0]                  body_beats;
  logic                                            load_end;
  logic                                            body_end;
  logic                                            req_tail;
  logic                                            req_open;
  logic                                            req_pending;
  logic                                            req_withdrawn;
  logic                                            rd_dropped;
  logic                                            body_close;
  logic         [ AXI_ADDR_W-1:0]                  tail_addr;
  logic         [  COMB_BEAT_W:0]                  body_req_beats;

  assign prep_valid_q = slot_q[0].valid;
  assign prep_q = slot_tok_q[0];
  assign prep_load_last = slot_q[0].state == P_LOAD && rd_beat && load_end;
  assign prep_status = (prep_load_last && (load_error_q || comb_rd_error_i)) ? CST_BUS_ERROR :
                       slot_q[0].status;
  assign prep_has_bank_q = slot_q[0].has_bank;
  assign prep_bank_q = slot_q[0].bank;
  assign prep_end_q = slot_end_q[0];
  assign prep_aborted = slot_aborted[0];
  // The head candidate may enter the receive stage with its last load beat.
  assign prep_ready      = slot_q[0].valid && (slot_q[0].state == P_DONE || prep_load_last) &&
                           (slot_q[0].has_bank || !slot_q[0].need_bank || prep_aborted);

  assign cand_ready_o = !slot_q[1].valid && run_q;
  assign cand_take = cand_valid_i && cand_ready_o;
  assign cand_slot = slot_q[0].valid && !recv_take;
  assign cand_aborted = (cand_i.status == CST_ABORTED) ||
                        (pend_abort_q && pend_abort_tag_q == cand_i.tag) || cand_abort_q ||
                        (abort_valid_i && abort_tag_i == cand_i.tag);
  assign cand_ok = cand_i.status == CST_CRC_PASS && !cand_aborted;

  for (genvar s = 0; s < PREP_SLOTS; s++) begin : g_slot
    assign slot_aborted[s]    = slot_q[s].aborted ||
                                (abort_valid_i && abort_tag_i == slot_tok_q[s].tag);
    assign slot_wants_bank[s] = slot_q[s].valid && slot_q[s].need_bank && !slot_q[s].has_bank &&
                                !slot_aborted[s];
    assign slot_body[s] = comb_body_count(slot_tok_q[s].n_log2) != '0;
    assign slot_tail_ready[s] = slot_q[s].has_bank && !slot_aborted[s];
    // Only the slot whose data is due has taken beats of its body.
    assign slot_body_count[s] = COMB_BEAT_W'(comb_body_count(slot_tok_q[s].n_log2));
    assign slot_body_taken[s] = (rd_slot == 1'(s)) ? load_beat_q == slot_body_count[s] :
                                !slot_body[s];
    assign slot_reading[s] = slot_q[s].valid && slot_q[s].state inside {P_HOLD, P_LOAD, P_DRAIN};
  end

  // The second slot requests its read once the first has requested its last
  // part.
  assign slot_turn[0] = 1'b1;
  assign slot_turn[1] = !(slot_q[0].valid && slot_q[0].state inside {P_WAIT, P_REQ, P_HOLD});

  // The head slot takes a bank first.
  assign alloc_slot = !slot_wants_bank[0];
  assign alloc = |slot_wants_bank && bank_free;

  assign req_slot = !(slot_q[0].valid && slot_q[0].state inside {P_REQ, P_HOLD});
  assign req_tail = slot_q[req_slot].state == P_HOLD;
  assign rd_slot = !slot_reading[0];
  assign rd_active = slot_reading[rd_slot];
  assign load_beats = comb_beat_count(slot_tok_q[rd_slot].n_log2);
  assign body_beats = comb_body_count(slot_tok_q[rd_slot].n_log2);
  assign load_end = load_beat_q == COMB_BEAT_W'(load_beats - 1'b1);
  assign body_end = body_beats != '0 && load_beat_q == COMB_BEAT_W'(body_beats - 1'b1);
  assign rd_beat = comb_rd_valid_i && comb_rd_ready_o;
  assign load_beat = rd_beat && slot_q[rd_slot].has_bank;

  // The read of an aborted candidate ends with its body.
  assign rd_dropped   = rd_active && (slot_q[rd_slot].state == P_DRAIN ||
                                      (slot_q[rd_slot].state == P_HOLD && slot_aborted[rd_slot]));
  assign body_close = rd_dropped && (slot_body_taken[rd_slot] || (rd_beat && body_end));

  always_comb begin
    slot_d = slot_q;
    for (int s = 0; s < PREP_SLOTS; s++) begin
      if (abort_valid_i && abort_tag_i == slot_tok_q[s].tag) slot_d[s].aborted = 1'b1;
      if (alloc && alloc_slot == 1'(s)) begin
        slot_d[s].has_bank = 1'b1;
        slot_d[s].bank     = bank_pick;
      end
      case (slot_q[s].state)
        // Only an earlier write-back to an overlapping buffer holds the read,
        // including one whose candidate has not sent it yet.
        P_WAIT: begin
          if (slot_aborted[s]) slot_d[s].state = P_DONE;
          else if (!slot_overlap[s] && slot_turn[s])
            slot_d[s].state = slot_body[s] ? P_REQ : P_HOLD;
        end

        // An abort withdraws a request not yet taken.
        P_REQ: begin
          if (slot_aborted[s]) slot_d[s].state = P_DONE;
          else if (comb_rd_req_ready_i) slot_d[s].state = P_HOLD;
        end

        P_HOLD: begin
          if (slot_aborted[s]) begin
            if (slot_body_taken[s] || (rd_beat && rd_slot == 1'(s) && body_end)) begin
              slot_d[s].state = P_DONE;
            end else begin
              slot_d[s].state = P_DRAIN;
            end
          end else if (slot_tail_ready[s] && comb_rd_req_ready_i) begin
            slot_d[s].state = P_LOAD;
          end
        end

        P_DRAIN: begin
          if (rd_beat && rd_slot == 1'(s) && body_end) slot_d[s].state = P_DONE;
        end

        // The load always runs to its last beat, so that no read data is
        // left behind in the job queue. Without a bank the beats are dropped.
        P_LOAD: begin
          if (rd_beat && rd_slot == 1'(s) && load_end) begin
            if (load_error_q || comb_rd_error_i) slot_d[s].status = CST_BUS_ERROR;
            slot_d[s].state = P_DONE;
          end
        end

        default: ;
      endcase
    end

    if (recv_take) begin
      slot_d[0] = slot_d[1];
      slot_d[1] = '0;
    end

    if (cand_take) begin
      slot_d[cand_slot].valid     = 1'b1;
      slot_d[cand_slot].state     = (cand_ok && cand_i.comb_read) ? P_WAIT : P_DONE;
      slot_d[cand_slot].status    = cand_i.status;
      slot_d[cand_slot].aborted   = cand_aborted;
      slot_d[cand_slot].need_bank = cand_ok;
      slot_d[cand_slot].has_bank  = 1'b0;
      slot_d[cand_slot].bank      = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q       <= '0;
      load_beat_q  <= '0;
      load_error_q <= 1'b0;
      pend_abort_q <= 1'b0;
      cand_abort_q <= 1'b0;
    end else begin
      slot_q <= slot_d;
      if (body_close) begin
        load_beat_q  <= '0;
        load_error_q <= 1'b0;
      end else if (rd_beat) begin
        load_beat_q  <= load_end ? '0 : load_beat_q + 1'b1;
        load_error_q <= !load_end && (load_error_q || comb_rd_error_i);
      end

      // Every abort is also kept for tokens still to come. A token of a later
      // job retires it, because tags only move forward.
      if (abort_valid_i) begin
        pend_abort_q <= 1'b1;
      end else if (cand_take && pend_abort_q && !tag_is_older(cand_i.tag, pend_abort_tag_q)) begin
        pend_abort_q <= 1'b0;
      end

      // The token waiting at the port keeps its own abort, because a later
      // abort of another job replaces the one kept above.
      if (cand_take) begin
        cand_abort_q <= 1'b0;
      end else if (cand_valid_i && abort_valid_i && abort_tag_i == cand_i.tag) begin
        cand_abort_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (recv_take) begin
      slot_tok_q[0] <= slot_tok_q[1];
      slot_end_q[0] <= slot_end_q[1];
    end
    if (cand_take) begin
      slot_tok_q[cand_slot] <= cand_i;
      slot_end_q[cand_slot] <= (AXI_ADDR_W + 1)'(cand_i.comb_addr) +
                               ((AXI_ADDR_W + 1)'(COMB_ENTRY_BYTES) << cand_i.n_log2);
    end
    if (abort_valid_i) pend_abort_tag_q <= abort_tag_i;
  end

  // ==========================================================================
  // Receive stage
  // ==========================================================================

  logic                        recv_valid_q;
  recv_e                       recv_state_q;
  cand_token_t                 recv_q;
  logic         [AXI_ADDR_W:0] recv_end_q;
  cand_status_e                recv_status_q;
  cand_status_e                recv_status_d;
  logic                        recv_abort_q;
  logic                        recv_has_bank_q;
  logic                        recv_bank_q;
  logic                        discard_q;
  logic         [     E_W-1:0] remain_q;
  logic         [     E_W-1:0] remain_d;
  logic         [    CB_W-1:0] k0_q;
  logic         [    CB_W-1:0] k0_d;
  logic                        recv_finish;
  logic                        recv_hand;
  logic                        recv_aborted;

  // Job and stream
  logic         [   TAG_W-1:0] job_tag_q;
  logic                        job_framed_q;
  logic                        job_framed_d;
  logic                        job_aborted_q;
  logic                        job_aborted_d;
  logic                        need_marker_q;
  logic                        need_marker_d;
  logic                        drain_tlast_q;
  logic                        drain_tlast_d;

  logic         [     POS_W:0] recv_n;
  logic         [    CB_W-1:0] k0_start;
  logic                        enter_aborted;
  logic                        enter_framed;

  assign recv_aborted = recv_valid_q &&
                        (recv_abort_q || (abort_valid_i && abort_tag_i == recv_q.tag));
  assign recv_n = (POS_W + 1)'(1) << recv_q.n_log2;
  assign k0_start     = (prep_q.mode == RR_PUNCTURE) ?
                        CB_W'((E_W + 1)'(1 << prep_q.n_log2) - (E_W + 1)'(prep_q.e)) : '0;

  // Stream classification
  logic             marked;
  logic [TAG_W-1:0] tag_diff;
  logic             beat_skip;
  logic             beat_data;
  logic             beat_framing;
  logic             beat_drain;
  logic             beat_full;
  logic             route_take;

  assign marked   = beat_user_i[0];
  assign tag_diff = beat_user_i[TAG_W:1] - recv_q.tag;

  always_comb begin
    beat_skip    = 1'b0;
    beat_data    = 1'b0;
    beat_framing = 1'b0;
    beat_drain   = 1'b0;
    if (recv_valid_q && recv_state_q == R_RECV && beat_valid_i && !recv_aborted) begin
      if (drain_tlast_q) begin
        beat_drain = !marked;
      end else if (need_marker_q) begin
        if (!marked || tag_diff[TAG_W-1]) beat_skip = 1'b1;
        else if (tag_diff == '0) beat_data = 1'b1;
        else beat_framing = 1'b1;
      end else if (marked) begin
        beat_framing = 1'b1;
      end else begin
        beat_data = 1'b1;
      end
    end
  end

  assign beat_full     = remain_q > E_W'(BANK_LANES);
  assign route_valid_o = beat_data && !discard_q;
  assign route_take    = route_valid_o && route_ready_i;
  assign beat_ready_o  = beat_skip || beat_drain || (beat_data && (discard_q || route_ready_i));

  always_comb begin
    route_keep_o = '1;
    if (!beat_full) route_keep_o = BANK_LANES'((32'(1) << remain_q) - 1);
  end
  assign route_k0_o   = k0_q;
  assign route_bank_o = recv_bank_q;
  assign cfg_n_log2_o = recv_q.n_log2;
  assign cfg_map_o    = recv_q.map;

  // Packet
  always_comb begin
    recv_status_d = recv_status_q;
    remain_d = remain_q;
    k0_d = k0_q;
    job_framed_d = job_framed_q;
    job_aborted_d = job_aborted_q || (abort_valid_i && abort_tag_i == job_tag_q) ||
                    (recv_valid_q && abort_valid_i && abort_tag_i == recv_q.tag);
    need_marker_d = need_marker_q;
    drain_tlast_d = drain_tlast_q;
    recv_finish = 1'b0;

    if (recv_valid_q && recv_state_q == R_RECV) begin
      if (recv_aborted) begin
        recv_status_d = CST_ABORTED;
        recv_finish   = 1'b1;
      end else if (beat_drain) begin
        if (beat_last_i) drain_tlast_d = 1'b0;
      end else if (beat_valid_i && drain_tlast_q && marked) begin
        drain_tlast_d = 1'b0;
      end else if (beat_framing) begin
        recv_status_d = CST_FRAMING;
        job_framed_d  = 1'b1;
        need_marker_d = 1'b1;
        recv_finish   = 1'b1;
      end else if (beat_data && discard_q) begin
        need_marker_d = 1'b0;
        if (beat_last_i) recv_finish = 1'b1;
      end else if (route_take) begin
        need_marker_d = 1'b0;
        if (beat_full) begin
          remain_d = remain_q - E_W'(BANK_LANES);
          k0_d     = k0_q + CB_W'(BANK_LANES);
          if (recv_q.mode == RR_REPEAT && k0_d == CB_W'(recv_n)) k0_d = '0;
          if (beat_last_i) begin
            recv_status_d = CST_LENGTH;
            recv_finish   = 1'b1;
          end
        end else begin
          recv_finish = 1'b1;
          if (!beat_last_i) begin
            recv_status_d = CST_LENGTH;
            drain_tlast_d = 1'b1;
          end
        end
      end
    end

    // A candidate that enters in the same cycle sees the job state left by
    // the one that leaves.
    enter_aborted = prep_aborted || (!prep_q.first && job_aborted_d);
    enter_framed  = !prep_q.first && job_framed_d;
    if (recv_take && prep_q.first) begin
      job_framed_d  = 1'b0;
      job_aborted_d = prep_aborted;
      need_marker_d = 1'b1;
    end else if (recv_take && enter_aborted) begin
      job_aborted_d = 1'b1;
    end
  end

  // Hand-over and receive registers
  logic done_valid;

  assign recv_hand = recv_valid_q && (recv_state_q == R_HAND || recv_finish) && !done_valid;
  assign recv_take = prep_ready && (!recv_valid_q || recv_hand);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recv_valid_q    <= 1'b0;
      recv_state_q    <= R_RECV;
      recv_status_q   <= CST_CRC_PASS;
      recv_abort_q    <= 1'b0;
      recv_has_bank_q <= 1'b0;
      recv_bank_q     <= 1'b0;
      discard_q       <= 1'b0;
      remain_q        <= '0;
      k0_q            <= '0;
      job_tag_q       <= '0;
      job_framed_q    <= 1'b0;
      job_aborted_q   <= 1'b0;
      need_marker_q   <= 1'b1;
      drain_tlast_q   <= 1'b0;
    end else begin
      recv_status_q <= recv_status_d;
      remain_q      <= remain_d;
      k0_q          <= k0_d;
      job_framed_q  <= job_framed_d;
      job_aborted_q <= job_aborted_d;
      need_marker_q <= need_marker_d;
      drain_tlast_q <= drain_tlast_d;
      if (recv_aborted) recv_abort_q <= 1'b1;
      if (recv_finish) recv_state_q <= R_HAND;
      if (recv_hand) recv_valid_q <= 1'b0;

      if (recv_take) begin
        recv_valid_q    <= 1'b1;
        recv_state_q    <= (enter_aborted || enter_framed) ? R_HAND : R_RECV;
        recv_abort_q    <= enter_aborted;
        recv_has_bank_q <= prep_has_bank_q;
        recv_bank_q     <= prep_bank_q;
        discard_q       <= prep_status != CST_CRC_PASS;
        remain_q        <= prep_q.e;
        k0_q            <= k0_start;
        if (enter_aborted) recv_status_q <= CST_ABORTED;
        else if (enter_framed) recv_status_q <= CST_FRAMING;
        else recv_status_q <= prep_status;
        if (prep_q.first) job_tag_q <= prep_q.tag;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (recv_take) begin
      recv_q     <= prep_q;
      recv_end_q <= prep_end_q;
    end
  end

  // ==========================================================================
  // Finish stage, write-back and pending ranges
  // ==========================================================================

  logic done_held;
  logic done_bank;

  cfy_llrin_comb #(
      .PREP_SLOTS(PREP_SLOTS)
  ) u_comb (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .abort_valid_i       (abort_valid_i),
      .abort_tag_i         (abort_tag_i),
      .head_valid_i        (slot_q[0].valid),
      .slot_tok_i          (slot_tok_q),
      .slot_end_i          (slot_end_q),
      .slot_overlap_o      (slot_overlap),
      .comb_rd_req_valid_i (comb_rd_req_valid_o),
      .recv_valid_i        (recv_valid_q),
      .recv_i              (recv_q),
      .recv_end_i          (recv_end_q),
      .recv_hand_i         (recv_hand),
      .recv_status_i       (recv_status_d),
      .recv_aborted_i      (recv_aborted),
      .recv_has_bank_i     (recv_has_bank_q),
      .recv_bank_i         (recv_bank_q),
      .done_valid_o        (done_valid),
      .done_held_o         (done_held),
      .done_bank_o         (done_bank),
      .release_o           (release_own),
      .pipe_busy_i         (pipe_busy_i),
      .wb_active_o         (wb_active_o),
      .wb_bank_o           (wb_bank_o),
      .wb_beat_o           (wb_beat_o),
      .wb_data_i           (wb_data_i),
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
      .bank_o              (bank_o)
  );

  // ==========================================================================
  // Bank bookkeeping
  // ==========================================================================

  for (genvar b = 0; b < 2; b++) begin : g_freed
    assign bank_freed[b] = (bank_release_i && bank_release_id_i == 1'(b)) ||
                           (release_own && done_bank == 1'(b));
  end

  logic [1:0][SHIFT_W-1:0] bank_shift_q;
  logic [1:0]              bank_shorten_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_busy_q   <= '0;
      next_bank_q   <= 1'b0;
      bank_loaded_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (bank_release_i && bank_release_id_i == 1'(b)) bank_busy_q[b] <= 1'b0;
      end
      if (release_own) bank_busy_q[done_bank] <= 1'b0;
      if (alloc) begin
        bank_busy_q[bank_pick]   <= 1'b1;
        next_bank_q              <= !bank_pick;
        bank_loaded_q[bank_pick] <= 1'b0;
      end
      if (load_beat && load_end) bank_loaded_q[slot_q[rd_slot].bank] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      bank_shift_q[bank_pick]   <= slot_tok_q[alloc_slot].llr_shift;
      bank_shorten_q[bank_pick] <= (slot_tok_q[alloc_slot].mode == RR_SHORTEN);
    end
  end

  assign bank_clear_o   = {alloc && bank_pick, alloc && !bank_pick};
  assign bank_loaded_o  = bank_loaded_q;
  assign bank_shift_o   = bank_shift_q;
  assign bank_shorten_o = bank_shorten_q;

  // ==========================================================================
  // Combining load
  // ==========================================================================

  always_comb begin
    load_valid_o = '0;
    load_acc_o   = '0;
    load_row_o   = ROW_W'(load_beat_q >> 1);
    for (int e = 0; e < COMB_LANES; e++) begin
      logic signed [8*COMB_ENTRY_BYTES-1:0] entry;
      acc_t                                 clamped;
      entry = comb_rd_data_i[e*8*COMB_ENTRY_BYTES+:8*COMB_ENTRY_BYTES];
      if (entry > 16'(ACC_MAX)) clamped = acc_t'(ACC_MAX);
      else if (entry < -16'(ACC_MAX)) clamped = acc_t'(-ACC_MAX);
      else clamped = acc_t'(entry);
      load_acc_o[load_beat_q[0]*COMB_LANES+e]   = clamped;
      load_valid_o[load_beat_q[0]*COMB_LANES+e] = load_beat;
    end
  end

  assign load_bank_o = slot_q[rd_slot].bank;
  assign req_open = slot_q[req_slot].state == P_REQ || (req_tail && slot_q[req_slot].has_bank);
  assign req_pending = slot_q[req_slot].valid && req_open;
  assign req_withdrawn = req_pending && slot_aborted[req_slot];
  assign tail_addr = AXI_ADDR_W'(slot_end_q[req_slot] - (AXI_ADDR_W + 1)'(COMB_TAIL_BYTES));
  assign body_req_beats = comb_body_count(slot_tok_q[req_slot].n_log2);
  assign comb_rd_req_valid_o = req_pending && !slot_aborted[req_slot];
  assign comb_rd_req_addr_o = req_tail ? tail_addr : slot_tok_q[req_slot].comb_addr;
  assign comb_rd_req_beats_o = req_tail ? 8'(COMB_TAIL) : 8'(body_req_beats);
  assign comb_rd_ready_o     = rd_active && (slot_q[rd_slot].has_bank ||
                                             !slot_q[rd_slot].need_bank || slot_q[rd_slot].aborted);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  localparam int unsigned HOLDERS = PREP_SLOTS + 2;

  logic [HOLDERS-1:0] held;
  logic [HOLDERS-1:0] held_bank;
  logic [HOLDERS-1:0] held_shared;
  logic [HOLDERS-1:0] held_unowned;

  assign held = {
    slot_q[1].valid && slot_q[1].has_bank,
    slot_q[0].valid && slot_q[0].has_bank,
    recv_valid_q && recv_has_bank_q,
    done_held
  };
  assign held_bank = {slot_q[1].bank, slot_q[0].bank, recv_bank_q, done_bank};

  always_comb begin
    held_shared = '0;
    for (int i = 0; i < HOLDERS; i++) begin
      held_unowned[i] = held[i] && !bank_busy_q[held_bank[i]];
      for (int j = i + 1; j < HOLDERS; j++) begin
        if (held[i] && held[j] && held_bank[i] == held_bank[j]) held_shared[i] = 1'b1;
      end
    end
  end

  `CFY_ASSERT_STABLE_HS(a_cand_hs, cand_valid_i, cand_ready_o, cand_i)
  // Only an abort may withdraw a combining read request.
  `CFY_ASSERT(
      a_comb_rd_req_hs,
      comb_rd_req_valid_o && !comb_rd_req_ready_i |=> req_withdrawn || (comb_rd_req_valid_o && $stable
      ({comb_rd_req_addr_o, comb_rd_req_beats_o})))
  // Only an abort may withdraw a beat offered to rate recovery.
  `CFY_ASSERT(a_route_hold, route_valid_o && !route_ready_i |=> (route_valid_o && $stable
                            (route_k0_o)) || recv_aborted)
  `CFY_ASSERT_NEVER(a_comb_rd_stray, comb_rd_valid_i && !rd_active)
  `CFY_ASSERT_NEVER(a_comb_rd_short, rd_beat && comb_rd_last_i != (load_end || body_end))
  // From the tail request to the last beat every beat is taken as offered.
  `CFY_ASSERT(a_comb_tail_taken, rd_active && slot_q[rd_slot].state == P_LOAD |-> comb_rd_ready_o)
  `CFY_ASSERT_NEVER(a_comb_rd_after_wb, comb_rd_req_valid_o && slot_overlap[req_slot])
  `CFY_ASSERT_NEVER(
      a_comb_req_order,
      slot_q[1].valid && slot_q[1].state inside {P_REQ, P_HOLD, P_LOAD, P_DRAIN} && slot_q[0].valid && slot_q[0].state inside {P_WAIT, P_REQ, P_HOLD})
  // No part of a read, the tail included, is requested once the abort of
  // its candidate is seen.
  `CFY_ASSERT_NEVER(a_comb_req_aborted, comb_rd_req_valid_o && slot_aborted[req_slot])
  `CFY_ASSERT_NEVER(
      a_comb_tail_aborted,
      comb_rd_req_valid_o && req_tail && (slot_q[req_slot].aborted || !slot_q[req_slot].has_bank))
  // The beat count is zero whenever no read is due, so the next buffer's
  // first beat is counted from zero.
  `CFY_ASSERT_NEVER(a_comb_count_closed, !rd_active && (load_beat_q != '0 || load_error_q))
  `CFY_ASSERT_NEVER(
      a_comb_drain_request,
      slot_q[req_slot].valid && slot_q[req_slot].state == P_DRAIN && comb_rd_req_valid_o)
  `CFY_ASSERT_NEVER(a_release_free, bank_release_i && !bank_busy_q[bank_release_id_i])
  `CFY_ASSERT_NEVER(a_release_held,
                    bank_release_i && (|(held & ~(held_bank ^{HOLDERS{bank_release_id_i}}))))
  `CFY_ASSERT_NEVER(a_bank_shared, |held_shared)
  `CFY_ASSERT_NEVER(a_bank_unowned, |held_unowned)
  `CFY_ASSERT_KNOWN(a_ctrl_known, {prep_valid_q, recv_valid_q, beat_ready_o, cand_ready_o,
                                   route_valid_o, comb_rd_req_valid_o})
  `CFY_COVER(c_framing_later_tag, beat_framing && need_marker_q)
  `CFY_COVER(c_framing_inside, beat_framing && !need_marker_q)
  `CFY_COVER(c_earlier_tag_drop, beat_skip && marked)
  `CFY_COVER(c_length_long, recv_finish && drain_tlast_d && !drain_tlast_q)
  `CFY_COVER(c_abort_in_recv, recv_valid_q && recv_state_q == R_RECV && recv_aborted)
  `CFY_COVER(c_both_banks_busy, &bank_busy_q)
  `CFY_COVER(c_load_beside_packet, load_beat && route_take)
  `CFY_COVER(c_wb_beside_packet, wb_active_o && route_take)
  `CFY_COVER(c_packet_back_to_back, recv_hand && recv_take)
  `CFY_COVER(c_two_prepared_banks, slot_q[0].has_bank && slot_q[1].has_bank)
  `CFY_COVER(c_tail_waits_bank, slot_q[0].valid && slot_q[0].state == P_HOLD && !slot_tail_ready[0])
  `CFY_COVER(c_body_dropped, rd_beat && rd_slot == 1'b0 && slot_q[0].state == P_DRAIN && body_end)
  `CFY_COVER(c_req_withdrawn, req_withdrawn && comb_rd_req_ready_i)

endmodule
