// ============================================================================
// cfy_llrin_frame.sv : packet framing, bank ownership and combining control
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
    input  logic                           route_busy_i,
    output logic          [  N_LOG2_W-1:0] cfg_n_log2_o,
    output subblock_map_t                  cfg_map_o,

    // Bank state
    output logic                    fill_bank_o,
    output logic [1:0]              bank_clear_o,
    output logic [1:0]              bank_loaded_o,
    output logic [1:0][SHIFT_W-1:0] bank_shift_o,
    output logic [1:0]              bank_shorten_o,

    // Combining load into the fill bank
    output logic [BANK_LANES-1:0] load_valid_o,
    output logic [     ROW_W-1:0] load_row_o,
    output acc_t [BANK_LANES-1:0] load_acc_o,

    // Write-back read of the fill bank
    output logic                   wb_active_o,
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

  typedef enum logic [3:0] {
    ST_IDLE      = 4'd0,
    ST_ALLOC     = 4'd1,
    ST_COMB_REQ  = 4'd2,
    ST_COMB_LOAD = 4'd3,
    ST_RECV      = 4'd4,
    ST_FLUSH     = 4'd5,
    ST_WB_REQ    = 4'd6,
    ST_WB_DATA   = 4'd7,
    ST_WB_DONE   = 4'd8,
    ST_EMIT      = 4'd9
  } state_e;

  // ==========================================================================
  // State
  // ==========================================================================

  state_e                                      state_q;
  state_e                                      state_d;
  cand_token_t                                 cur_q;
  cand_status_e                                status_q;
  cand_status_e                                status_d;
  logic                                        discard_q;
  logic                                        discard_d;
  logic                                        has_bank_q;
  logic                                        has_bank_d;
  logic                                        fill_bank_q;
  logic                                        fill_bank_d;
  logic                                        comb_updated_q;
  logic                                        comb_updated_d;
  logic         [        E_W-1:0]              remain_q;
  logic         [        E_W-1:0]              remain_d;
  logic         [       CB_W-1:0]              k0_q;
  logic         [       CB_W-1:0]              k0_d;
  logic                                        cur_abort_q;
  logic                                        comb_error_q;
  logic                                        comb_error_d;
  logic         [COMB_BEAT_W-1:0]              comb_beat_q;
  logic         [COMB_BEAT_W-1:0]              comb_beat_d;
  logic                                        wb_done_q;
  logic                                        wb_done_d;
  logic                                        wb_error_q;
  logic                                        wb_error_d;

  // Job and stream
  logic         [      TAG_W-1:0]              job_tag_q;
  logic                                        job_framed_q;
  logic                                        job_framed_d;
  logic                                        job_aborted_q;
  logic                                        job_aborted_d;
  logic                                        need_marker_q;
  logic                                        need_marker_d;
  logic                                        drain_tlast_q;
  logic                                        drain_tlast_d;
  logic                                        pend_abort_q;
  logic         [      TAG_W-1:0]              pend_abort_tag_q;

  // Banks
  logic         [            1:0]              bank_busy_q;
  logic                                        next_bank_q;
  logic         [            1:0]              bank_loaded_q;
  logic         [            1:0][SHIFT_W-1:0] bank_shift_q;
  logic         [            1:0]              bank_shorten_q;

  // ==========================================================================
  // Candidate decode
  // ==========================================================================

  function automatic logic tag_is_older(logic [TAG_W-1:0] tag, logic [TAG_W-1:0] ref_tag);
    logic [TAG_W-1:0] diff;
    diff = tag - ref_tag;
    return diff[TAG_W-1];
  endfunction

  logic                 cand_take;
  logic                 cand_aborted;
  logic                 cand_framed;
  logic                 abort_cur;
  logic                 cur_aborted;
  logic [      POS_W:0] n_value;
  logic [     CB_W-1:0] k0_start;
  logic [COMB_BEAT_W:0] comb_beats;

  logic                 run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  assign cand_ready_o = (state_q == ST_IDLE) && run_q;
  assign cand_take = cand_valid_i && cand_ready_o;

  assign cand_aborted = (cand_i.status == CST_ABORTED) ||
                        (pend_abort_q && pend_abort_tag_q == cand_i.tag) ||
                        (abort_valid_i && abort_tag_i == cand_i.tag) ||
                        (!cand_i.first && job_aborted_q);
  assign cand_framed = !cand_i.first && job_framed_q;

  assign abort_cur = (state_q != ST_IDLE) && abort_valid_i && (abort_tag_i == cur_q.tag);
  assign cur_aborted = cur_abort_q || abort_cur;

  assign n_value = (POS_W + 1)'(1) << cur_q.n_log2;
  assign k0_start     = (cand_i.mode == RR_PUNCTURE) ?
                        CB_W'((E_W + 1)'(1 << cand_i.n_log2) - (E_W + 1)'(cand_i.e)) : '0;
  assign comb_beats = (COMB_BEAT_W + 1)'(n_value >> $clog2(COMB_LANES));

  // ==========================================================================
  // Stream classification
  // ==========================================================================

  logic             marked;
  logic [TAG_W-1:0] tag_diff;
  logic             beat_skip;
  logic             beat_data;
  logic             beat_framing;
  logic             beat_drain;
  logic             beat_full;
  logic             route_take;

  assign marked   = beat_user_i[0];
  assign tag_diff = beat_user_i[TAG_W:1] - cur_q.tag;

  always_comb begin
    beat_skip    = 1'b0;
    beat_data    = 1'b0;
    beat_framing = 1'b0;
    beat_drain   = 1'b0;
    if (state_q == ST_RECV && beat_valid_i && !cur_aborted) begin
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
  assign cfg_n_log2_o = cur_q.n_log2;
  assign cfg_map_o    = cur_q.map;

  // ==========================================================================
  // Bank choice
  // ==========================================================================

  logic bank_free;
  logic bank_pick;
  logic alloc;
  logic release_own;

  assign bank_free = !(&bank_busy_q);
  assign bank_pick = bank_busy_q[next_bank_q] ? !next_bank_q : next_bank_q;

  // ==========================================================================
  // Output queue
  // ==========================================================================

  logic              out_ready;
  logic        [1:0] out_count;
  bank_token_t       out_token;

  always_comb begin
    out_token              = '0;
    out_token.cand         = cur_q;
    out_token.cand.status  = status_q;
    out_token.bank         = (status_q == CST_CRC_PASS) ? fill_bank_q : 1'b0;
    out_token.comb_updated = comb_updated_q;
  end

  // The fill level is only watched by a cover point
  logic unused_out_count;
  assign unused_out_count = ^out_count;

  cfy_fifo #(
      .DEPTH(2),
      .T    (bank_token_t)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(state_q == ST_EMIT),
      .push_ready_o(out_ready),
      .push_data_i (out_token),
      .pop_valid_o (bank_valid_o),
      .pop_ready_i (bank_ready_i),
      .pop_data_o  (bank_o),
      .count_o     (out_count)
  );

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  logic comb_last_beat;
  assign comb_last_beat = (comb_beat_q == COMB_BEAT_W'(comb_beats - 1'b1));

  always_comb begin
    state_d        = state_q;
    status_d       = status_q;
    discard_d      = discard_q;
    has_bank_d     = has_bank_q;
    fill_bank_d    = fill_bank_q;
    comb_updated_d = comb_updated_q;
    remain_d       = remain_q;
    k0_d           = k0_q;
    comb_error_d   = comb_error_q;
    comb_beat_d    = comb_beat_q;
    wb_done_d      = wb_done_q || comb_wr_done_valid_i;
    wb_error_d     = wb_error_q || (comb_wr_done_valid_i && comb_wr_done_error_i);
    job_framed_d   = job_framed_q;
    job_aborted_d  = job_aborted_q || abort_cur || (abort_valid_i && abort_tag_i == job_tag_q);
    need_marker_d  = need_marker_q;
    drain_tlast_d  = drain_tlast_q;
    alloc          = 1'b0;
    release_own    = 1'b0;

    case (state_q)
      ST_IDLE: begin
        if (cand_take) begin
          status_d       = cand_i.status;
          discard_d      = (cand_i.status != CST_CRC_PASS);
          has_bank_d     = 1'b0;
          comb_updated_d = 1'b0;
          remain_d       = cand_i.e;
          k0_d           = k0_start;
          wb_done_d      = 1'b0;
          wb_error_d     = 1'b0;
          if (cand_i.first) begin
            job_framed_d  = 1'b0;
            job_aborted_d = 1'b0;
            need_marker_d = 1'b1;
          end
          if (cand_aborted) begin
            status_d      = CST_ABORTED;
            job_aborted_d = 1'b1;
            state_d       = ST_EMIT;
          end else if (cand_framed) begin
            status_d = CST_FRAMING;
            state_d  = ST_EMIT;
          end else if (cand_i.status != CST_CRC_PASS) begin
            state_d = ST_RECV;
          end else begin
            state_d = ST_ALLOC;
          end
        end
      end

      ST_ALLOC: begin
        if (cur_aborted) begin
          status_d = CST_ABORTED;
          state_d  = ST_EMIT;
        end else if (bank_free) begin
          alloc       = 1'b1;
          has_bank_d  = 1'b1;
          fill_bank_d = bank_pick;
          state_d     = cur_q.comb_read ? ST_COMB_REQ : ST_RECV;
        end
      end

      // The request is held until taken, and the load always runs to its
      // last beat so that no read data is left behind in the job queue.
      ST_COMB_REQ: begin
        comb_beat_d  = '0;
        comb_error_d = 1'b0;
        if (comb_rd_req_ready_i) state_d = ST_COMB_LOAD;
      end

      ST_COMB_LOAD: begin
        if (comb_rd_valid_i) begin
          comb_beat_d  = comb_beat_q + 1'b1;
          comb_error_d = comb_error_q || comb_rd_error_i;
          if (comb_rd_last_i) begin
            if (cur_aborted) begin
              status_d = CST_ABORTED;
              state_d  = ST_EMIT;
            end else if (comb_error_q || comb_rd_error_i) begin
              status_d  = CST_BUS_ERROR;
              discard_d = 1'b1;
              state_d   = ST_RECV;
            end else begin
              state_d = ST_RECV;
            end
          end
        end
      end

      ST_RECV: begin
        if (cur_aborted) begin
          status_d = CST_ABORTED;
          state_d  = ST_FLUSH;
        end else if (beat_drain) begin
          if (beat_last_i) drain_tlast_d = 1'b0;
        end else if (beat_valid_i && drain_tlast_q && marked) begin
          drain_tlast_d = 1'b0;
        end else if (beat_framing) begin
          status_d      = CST_FRAMING;
          job_framed_d  = 1'b1;
          need_marker_d = 1'b1;
          state_d       = ST_FLUSH;
        end else if (beat_data && discard_q) begin
          need_marker_d = 1'b0;
          if (beat_last_i) state_d = ST_FLUSH;
        end else if (route_take) begin
          need_marker_d = 1'b0;
          if (beat_full) begin
            remain_d = remain_q - E_W'(BANK_LANES);
            k0_d     = k0_q + CB_W'(BANK_LANES);
            if (cur_q.mode == RR_REPEAT && k0_d == CB_W'(n_value)) k0_d = '0;
            if (beat_last_i) begin
              status_d = CST_LENGTH;
              state_d  = ST_FLUSH;
            end
          end else begin
            state_d = ST_FLUSH;
            if (!beat_last_i) begin
              status_d      = CST_LENGTH;
              drain_tlast_d = 1'b1;
            end
          end
        end
      end

      ST_FLUSH: begin
        if (!route_busy_i) begin
          if (cur_aborted) begin
            status_d = CST_ABORTED;
            state_d  = ST_EMIT;
          end else if (status_q == CST_CRC_PASS && cur_q.comb_write) begin
            state_d = ST_WB_REQ;
          end else begin
            state_d = ST_EMIT;
          end
        end
      end

      // Once the request is out the write-back always completes.
      ST_WB_REQ: begin
        comb_beat_d = '0;
        wb_done_d   = 1'b0;
        wb_error_d  = 1'b0;
        if (comb_wr_req_ready_i) state_d = ST_WB_DATA;
      end

      ST_WB_DATA: begin
        if (comb_wr_ready_i) begin
          comb_beat_d = comb_beat_q + 1'b1;
          if (comb_last_beat) state_d = ST_WB_DONE;
        end
      end

      ST_WB_DONE: begin
        if (wb_done_d) begin
          comb_updated_d = !wb_error_d;
          if (cur_aborted) status_d = CST_ABORTED;
          else if (wb_error_d) status_d = CST_BUS_ERROR;
          state_d = ST_EMIT;
        end
      end

      ST_EMIT: begin
        if (out_ready) begin
          release_own = has_bank_q && (status_q != CST_CRC_PASS);
          state_d     = ST_IDLE;
        end
      end

      default: state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= ST_IDLE;
      status_q         <= CST_CRC_PASS;
      discard_q        <= 1'b0;
      has_bank_q       <= 1'b0;
      fill_bank_q      <= 1'b0;
      comb_updated_q   <= 1'b0;
      remain_q         <= '0;
      k0_q             <= '0;
      cur_abort_q      <= 1'b0;
      comb_error_q     <= 1'b0;
      comb_beat_q      <= '0;
      wb_done_q        <= 1'b0;
      wb_error_q       <= 1'b0;
      job_tag_q        <= '0;
      job_framed_q     <= 1'b0;
      job_aborted_q    <= 1'b0;
      need_marker_q    <= 1'b1;
      drain_tlast_q    <= 1'b0;
      pend_abort_q     <= 1'b0;
      pend_abort_tag_q <= '0;
    end else begin
      state_q        <= state_d;
      status_q       <= status_d;
      discard_q      <= discard_d;
      has_bank_q     <= has_bank_d;
      fill_bank_q    <= fill_bank_d;
      comb_updated_q <= comb_updated_d;
      remain_q       <= remain_d;
      k0_q           <= k0_d;
      comb_error_q   <= comb_error_d;
      comb_beat_q    <= comb_beat_d;
      wb_done_q      <= wb_done_d;
      wb_error_q     <= wb_error_d;
      job_framed_q   <= job_framed_d;
      job_aborted_q  <= job_aborted_d;
      need_marker_q  <= need_marker_d;
      drain_tlast_q  <= drain_tlast_d;

      if (cand_take) begin
        cur_abort_q <= 1'b0;
        if (cand_i.first) job_tag_q <= cand_i.tag;
      end else if (abort_cur) begin
        cur_abort_q <= 1'b1;
      end

      // Every abort is also kept for tokens still to come. A token of a later
      // job retires it, because tags only move forward.
      if (abort_valid_i) begin
        pend_abort_q     <= 1'b1;
        pend_abort_tag_q <= abort_tag_i;
      end else if (cand_take && pend_abort_q && !tag_is_older(cand_i.tag, pend_abort_tag_q)) begin
        pend_abort_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_take) cur_q <= cand_i;
  end

  // ==========================================================================
  // Bank bookkeeping
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_busy_q    <= '0;
      next_bank_q    <= 1'b0;
      bank_loaded_q  <= '0;
      bank_shift_q   <= '0;
      bank_shorten_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (bank_release_i && bank_release_id_i == 1'(b)) bank_busy_q[b] <= 1'b0;
      end
      if (release_own) bank_busy_q[fill_bank_q] <= 1'b0;
      if (alloc) begin
        bank_busy_q[bank_pick]    <= 1'b1;
        next_bank_q               <= !bank_pick;
        bank_loaded_q[bank_pick]  <= 1'b0;
        bank_shift_q[bank_pick]   <= cur_q.llr_shift;
        bank_shorten_q[bank_pick] <= (cur_q.mode == RR_SHORTEN);
      end
      if (state_q == ST_COMB_LOAD && comb_rd_valid_i && comb_rd_last_i) begin
        bank_loaded_q[fill_bank_q] <= 1'b1;
      end
    end
  end

  assign fill_bank_o    = fill_bank_q;
  assign bank_clear_o   = {alloc && bank_pick, alloc && !bank_pick};
  assign bank_loaded_o  = bank_loaded_q;
  assign bank_shift_o   = bank_shift_q;
  assign bank_shorten_o = bank_shorten_q;

  // ==========================================================================
  // Combining traffic
  // ==========================================================================

  always_comb begin
    load_valid_o = '0;
    load_acc_o   = '0;
    load_row_o   = ROW_W'(comb_beat_q >> 1);
    for (int e = 0; e < COMB_LANES; e++) begin
      logic signed [8*COMB_ENTRY_BYTES-1:0] entry;
      acc_t                                 clamped;
      entry = comb_rd_data_i[e*8*COMB_ENTRY_BYTES+:8*COMB_ENTRY_BYTES];
      if (entry > 16'(ACC_MAX)) clamped = acc_t'(ACC_MAX);
      else if (entry < -16'(ACC_MAX)) clamped = acc_t'(-ACC_MAX);
      else clamped = acc_t'(entry);
      load_acc_o[comb_beat_q[0]*COMB_LANES+e]   = clamped;
      load_valid_o[comb_beat_q[0]*COMB_LANES+e] = (state_q == ST_COMB_LOAD) && comb_rd_valid_i;
    end
  end

  assign comb_rd_req_valid_o = (state_q == ST_COMB_REQ);
  assign comb_rd_req_addr_o  = cur_q.comb_addr;
  assign comb_rd_req_beats_o = 8'(comb_beats);
  assign comb_rd_ready_o     = (state_q == ST_COMB_LOAD);

  assign comb_wr_req_valid_o = (state_q == ST_WB_REQ);
  assign comb_wr_req_addr_o  = cur_q.comb_addr;
  assign comb_wr_req_beats_o = 8'(comb_beats);
  assign comb_wr_valid_o     = (state_q == ST_WB_DATA);
  assign comb_wr_data_o      = wb_data_i;
  assign comb_wr_last_o      = comb_last_beat;
  assign wb_active_o         = (state_q == ST_WB_DATA);
  assign wb_beat_o           = comb_beat_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ASSERT_STABLE_HS(a_cand_hs, cand_valid_i, cand_ready_o, cand_i)
  `CFY_ASSERT_STABLE_HS(a_comb_rd_req_hs, comb_rd_req_valid_o, comb_rd_req_ready_i, {
                        comb_rd_req_addr_o, comb_rd_req_beats_o})
  `CFY_ASSERT_STABLE_HS(a_comb_wr_req_hs, comb_wr_req_valid_o, comb_wr_req_ready_i, {
                        comb_wr_req_addr_o, comb_wr_req_beats_o})
  `CFY_ASSERT_STABLE_HS(a_comb_wr_hs, comb_wr_valid_o, comb_wr_ready_i, {comb_wr_data_o,
                                                                         comb_wr_last_o})
  // An abort may withdraw a beat offered to rate recovery, nothing else may
  `CFY_ASSERT(a_route_hold, route_valid_o && !route_ready_i |=> (route_valid_o && $stable
                            (route_k0_o)) || cur_aborted)
  `CFY_ASSERT_NEVER(a_comb_rd_stray, comb_rd_valid_i && state_q != ST_COMB_LOAD)
  `CFY_ASSERT_NEVER(a_comb_rd_short,
                    state_q == ST_COMB_LOAD && comb_rd_valid_i && comb_rd_last_i != comb_last_beat)
  `CFY_ASSERT_NEVER(a_wb_done_stray,
                    comb_wr_done_valid_i && !(state_q inside {ST_WB_DATA, ST_WB_DONE}))
  `CFY_ASSERT_NEVER(a_release_free, bank_release_i && !bank_busy_q[bank_release_id_i])
  `CFY_ASSERT_NEVER(
      a_release_filling,
      bank_release_i && has_bank_q && bank_release_id_i == fill_bank_q && state_q != ST_IDLE)
  `CFY_ASSERT(a_bank_owned, has_bank_q && state_q != ST_IDLE |-> bank_busy_q[fill_bank_q])
  `CFY_ASSERT_NEVER(a_flush_route_idle, state_q == ST_IDLE && route_busy_i)
  `CFY_ASSERT(a_ok_has_bank, state_q == ST_EMIT && status_q == CST_CRC_PASS |-> has_bank_q)
  `CFY_ASSERT_KNOWN(a_ctrl_known, {state_q, beat_ready_o, cand_ready_o, route_valid_o,
                                   comb_rd_req_valid_o, comb_wr_req_valid_o, comb_wr_valid_o,
                                   bank_valid_o})
  `CFY_COVER(c_framing_later_tag, beat_framing && need_marker_q)
  `CFY_COVER(c_framing_inside, beat_framing && !need_marker_q)
  `CFY_COVER(c_earlier_tag_drop, beat_skip && marked)
  `CFY_COVER(c_length_long, state_q == ST_RECV && drain_tlast_d && !drain_tlast_q)
  `CFY_COVER(c_abort_in_recv, state_q == ST_RECV && abort_cur)
  `CFY_COVER(c_both_banks_busy, &bank_busy_q)
  `CFY_COVER(c_out_queue_full, out_count == 2'd2)

endmodule
