// ============================================================================
// cfy_jobq_comb.sv : combining buffer reads and write-backs
// ============================================================================

`include "cfy_assert.svh"

module cfy_jobq_comb
  import cfy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // requests from the front end
    input  logic                  comb_rd_req_valid_i,
    output logic                  comb_rd_req_ready_o,
    input  logic [AXI_ADDR_W-1:0] comb_rd_req_addr_i,
    input  logic [           7:0] comb_rd_req_beats_i,
    output logic                  comb_rd_valid_o,
    input  logic                  comb_rd_ready_i,
    output logic [AXI_DATA_W-1:0] comb_rd_data_o,
    output logic                  comb_rd_last_o,
    output logic                  comb_rd_error_o,
    input  logic                  comb_wr_req_valid_i,
    output logic                  comb_wr_req_ready_o,
    input  logic [AXI_ADDR_W-1:0] comb_wr_req_addr_i,
    input  logic [           7:0] comb_wr_req_beats_i,
    input  logic                  comb_wr_valid_i,
    output logic                  comb_wr_ready_o,
    input  logic [AXI_DATA_W-1:0] comb_wr_data_i,
    output logic                  comb_wr_done_valid_o,
    output logic                  comb_wr_done_error_o,

    // reads with ID 2
    output logic                  rd_req_valid_o,
    input  logic                  rd_req_ready_i,
    output logic [AXI_ADDR_W-1:0] rd_req_addr_o,
    output logic [           8:0] rd_req_beats_o,
    input  logic                  rd_valid_i,
    output logic                  rd_ready_o,
    input  logic [AXI_DATA_W-1:0] rd_data_i,
    input  logic                  rd_last_i,
    input  logic                  rd_error_i,
    input  logic                  rd_arrive_i,

    // writes with ID 2
    output logic                  wr_req_valid_o,
    input  logic                  wr_req_ready_i,
    output logic [AXI_ADDR_W-1:0] wr_req_addr_o,
    output logic [           8:0] wr_req_beats_o,
    output logic                  wr_valid_o,
    input  logic                  wr_ready_i,
    output logic [AXI_DATA_W-1:0] wr_data_o,
    input  logic                  wr_done_valid_i,
    input  logic                  wr_done_error_i
);

  // A combining read is held while an earlier write-back to an overlapping
  // range awaits its response, because AXI does not order a read after a
  // write. The pending ranges are kept in request order and compared at once.
  // The read request is taken at once and waits here for the write-backs
  // that were pending when it was taken. Its ready therefore does not depend
  // on the range compare, which would otherwise run from the requested
  // address to the ready port in one cycle.
  localparam int unsigned COMB_PEND = 4;
  localparam int unsigned COMB_PEND_W = $clog2(COMB_PEND);

  logic [  COMB_PEND-1:0]               pend_valid_q;
  logic [  COMB_PEND-1:0][AXI_ADDR_W:0] pend_base_q;
  logic [  COMB_PEND-1:0][AXI_ADDR_W:0] pend_end_q;
  logic [COMB_PEND_W-1:0]               pend_head_q;
  logic [COMB_PEND_W-1:0]               pend_tail_q;
  logic [  COMB_PEND-1:0]               pend_done;
  logic [  COMB_PEND-1:0]               hold_mask_q;
  logic [  COMB_PEND-1:0]               pend_hit;
  logic [   AXI_ADDR_W:0]               read_end_q;
  logic                                 comb_rd_take;
  logic                                 comb_rd_hold;
  logic                                 comb_wr_full;
  logic                                 comb_wr_take;
  logic                                 comb_wr_done;

  assign comb_rd_take = comb_rd_req_valid_i && comb_rd_req_ready_o;
  assign comb_wr_take = comb_wr_req_valid_i && comb_wr_req_ready_o;
  assign comb_wr_done = wr_done_valid_i;
  assign comb_wr_full = &pend_valid_q;
  assign pend_done    = comb_wr_done ? COMB_PEND'(1) << pend_head_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= '0;
      pend_head_q  <= '0;
      pend_tail_q  <= '0;
      hold_mask_q  <= '0;
    end else begin
      if (comb_wr_done) begin
        pend_valid_q[pend_head_q] <= 1'b0;
        pend_head_q               <= pend_head_q + 1'b1;
      end
      if (comb_wr_take) begin
        pend_valid_q[pend_tail_q] <= 1'b1;
        pend_tail_q               <= pend_tail_q + 1'b1;
      end
      hold_mask_q <= (comb_rd_take ? pend_valid_q : hold_mask_q) & ~pend_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (comb_rd_take) begin
      read_end_q <= (AXI_ADDR_W + 1)'(comb_rd_req_addr_i) +
                    (AXI_ADDR_W + 1)'({comb_rd_req_beats_i, 4'b0000});
    end
  end

  always_ff @(posedge clk_i) begin
    if (comb_wr_take) begin
      pend_base_q[pend_tail_q] <= (AXI_ADDR_W + 1)'(comb_wr_req_addr_i);
      pend_end_q[pend_tail_q]  <= (AXI_ADDR_W + 1)'(comb_wr_req_addr_i) +
                                  (AXI_ADDR_W + 1)'({comb_wr_req_beats_i, 4'b0000});
    end
  end

  // A buffer read is requested from the read port in pieces of four beats.
  // The port holds one 16-beat burst of data, so short bursts keep four in
  // flight instead of one and the buffer streams at the memory latency.
  localparam int unsigned COMB_PIECE = 4;

  logic                  piece_busy_q;
  logic [AXI_ADDR_W-1:0] piece_addr_q;
  logic [           7:0] piece_left_q;
  logic [           7:0] piece_beats;
  logic                  piece_final;
  logic                  piece_issue;
  logic                  piece_flag_ready;
  logic                  piece_flag_valid;
  logic                  piece_flag;
  logic                  piece_end;
  logic [           3:0] piece_flag_count;

  assign piece_final = piece_left_q <= 8'(COMB_PIECE);
  assign piece_beats = piece_final ? piece_left_q : 8'(COMB_PIECE);
  assign piece_issue = rd_req_valid_o && rd_req_ready_i;
  assign piece_end   = rd_valid_i && rd_ready_o && rd_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      piece_busy_q <= 1'b0;
      piece_left_q <= '0;
    end else if (comb_rd_take) begin
      piece_busy_q <= 1'b1;
      piece_left_q <= comb_rd_req_beats_i;
    end else if (piece_issue) begin
      piece_busy_q <= !piece_final;
      piece_left_q <= piece_left_q - piece_beats;
    end
  end

  always_ff @(posedge clk_i) begin
    if (comb_rd_take) begin
      piece_addr_q <= comb_rd_req_addr_i;
    end else if (piece_issue) begin
      piece_addr_q <= piece_addr_q + AXI_ADDR_W'({piece_beats, 4'b0000});
    end
  end

  // ==========================================================================
  // Start of a request
  // ==========================================================================

  // The first piece of a request waits until no beat of the port is left in
  // the read engine's RAM. The front end asks for the last piece of a buffer
  // only once it can load it, or takes the beats of an aborted candidate's
  // body as they come, so from then on every beat passes the engine in two
  // cycles and the buffer's last beat is loaded two cycles after the R
  // channel. The count mirrors the engine: a beat spends one cycle in its R
  // register and then goes to the output stage, which holds one beat while
  // its consumer keeps up, or to the RAM.
  localparam int unsigned HELD_W = 6;

  logic              arrive_q;
  logic [HELD_W-1:0] held_q;
  logic [HELD_W-1:0] held_behind;
  logic              drained;
  logic              first_piece_q;
  logic              piece_open;
  logic              beat_out;

  assign beat_out    = rd_valid_i && rd_ready_o;
  assign held_behind = held_q - HELD_W'(arrive_q);
  assign drained     = held_behind <= HELD_W'(rd_valid_i);
  assign piece_open  = !first_piece_q || drained;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_q      <= 1'b0;
      held_q        <= '0;
      first_piece_q <= 1'b0;
    end else begin
      arrive_q <= rd_arrive_i;
      held_q   <= held_q + HELD_W'(rd_arrive_i) - HELD_W'(beat_out);
      if (comb_rd_take) first_piece_q <= 1'b1;
      else if (piece_issue) first_piece_q <= 1'b0;
    end
  end

  // The held read against the write-backs it waits for
  for (genvar i = 0; i < COMB_PEND; i++) begin : g_comb_pend
    assign pend_hit[i] = hold_mask_q[i] && (AXI_ADDR_W + 1)'(piece_addr_q) < pend_end_q[i] &&
                         pend_base_q[i] < read_end_q;
  end

  assign comb_rd_hold = |pend_hit;

  // Which pieces end a buffer, in request order
  cfy_fifo #(
      .WIDTH(1),
      .DEPTH(8)
  ) u_comb_piece (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(piece_issue),
      .push_ready_o(piece_flag_ready),
      .push_data_i (piece_final),
      .pop_valid_o (piece_flag_valid),
      .pop_ready_i (piece_end),
      .pop_data_o  (piece_flag),
      .count_o     (piece_flag_count)
  );

  logic unused_piece_count;
  assign unused_piece_count   = ^piece_flag_count;

  assign rd_req_valid_o       = piece_busy_q && piece_flag_ready && !comb_rd_hold && piece_open;
  assign rd_req_addr_o        = piece_addr_q;
  assign rd_req_beats_o       = {1'b0, piece_beats};
  assign comb_rd_req_ready_o  = !piece_busy_q;
  assign comb_rd_valid_o      = rd_valid_i;
  assign rd_ready_o           = comb_rd_ready_i;
  assign comb_rd_data_o       = rd_data_i;
  assign comb_rd_last_o       = rd_last_i && piece_flag;
  assign comb_rd_error_o      = rd_error_i;

  assign wr_req_valid_o       = comb_wr_req_valid_i && !comb_wr_full;
  assign wr_req_addr_o        = comb_wr_req_addr_i;
  assign wr_req_beats_o       = {1'b0, comb_wr_req_beats_i};
  assign comb_wr_req_ready_o  = wr_req_ready_i && !comb_wr_full;
  assign wr_valid_o           = comb_wr_valid_i;
  assign comb_wr_ready_o      = wr_ready_i;
  assign wr_data_o            = comb_wr_data_i;
  assign comb_wr_done_valid_o = wr_done_valid_i;
  assign comb_wr_done_error_o = wr_done_error_i;


  // ==========================================================================
  // Checks
  // ==========================================================================

  `CFY_ASSERT_STABLE_HS(a_comb_rd_hs, comb_rd_valid_o, comb_rd_ready_i, {
                        comb_rd_data_o, comb_rd_last_o, comb_rd_error_o})
  `CFY_ASSERT_NEVER(a_comb_pend_wrap, comb_wr_take && pend_valid_q[pend_tail_q])
  `CFY_ASSERT_NEVER(a_comb_done_extra, comb_wr_done && !pend_valid_q[pend_head_q])
  `CFY_ASSERT_NEVER(a_comb_piece_stray, piece_end && !piece_flag_valid)
  `CFY_ASSERT_NEVER(a_comb_hold_pending, (hold_mask_q & ~pend_valid_q) != '0)
  `CFY_ASSERT(a_comb_drained_hold, drained && comb_rd_ready_i |=> drained)
  `CFY_ASSERT_NEVER(a_comb_held_wrap, beat_out && held_q == '0)
  `CFY_COVER(c_comb_start_waits, piece_busy_q && first_piece_q && !drained)
  `CFY_COVER(c_comb_read_beside_write, rd_req_valid_o && rd_req_ready_i && (|pend_valid_q))
  `CFY_COVER(c_comb_read_held, piece_busy_q && comb_rd_hold)

endmodule
