// ============================================================================
// cfy_jobq_fv_wr.sv : write engine model for the job queue proofs
// ============================================================================

`include "cfy_fv.svh"

module cfy_jobq_fv_wr
  import cfy_pkg::*;
#(
    parameter int unsigned TRACK   = 4,
    parameter int unsigned KEEP_W  = 16,
    parameter int unsigned COUNT_W = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // port under proof
    input logic                  req_valid_i,
    input logic                  req_ready_i,
    input logic [AXI_ADDR_W-1:0] req_addr_i,
    input logic [           8:0] req_beats_i,
    input logic                  wr_valid_i,
    input logic                  wr_ready_i,
    input logic                  done_valid_i,

    // model state
    output logic               req_take_o,
    output logic               beat_take_o,
    output logic [COUNT_W-1:0] beat_index_o,
    output logic [ KEEP_W-1:0] beat_addr_o,
    output logic [COUNT_W-1:0] beat_total_o,
    output logic [ KEEP_W-1:0] done_addr_o
);

  localparam int unsigned PTR_W = $clog2(TRACK) + 1;

  // ==========================================================================
  // Accepted requests
  // ==========================================================================

  // One table holds every accepted request until its response. The data
  // pointer trails the accept pointer, and the response pointer trails the
  // data pointer, because a response needs the last beat of its burst.
  logic [  TRACK-1:0][ KEEP_W-1:0] addr_q;
  logic [  TRACK-1:0][COUNT_W-1:0] beats_q;
  logic [    PTR_W-1:0]            acc_q;
  logic [    PTR_W-1:0]            data_q;
  logic [    PTR_W-1:0]            resp_q;
  logic [  COUNT_W-1:0]            beat_q;
  logic                            full;
  logic                            data_open;
  logic                            resp_open;
  logic                            beat_last;

  assign full      = (acc_q - resp_q) == PTR_W'(TRACK);
  assign data_open = acc_q != data_q;
  assign resp_open = data_q != resp_q;

  assign req_take_o   = req_valid_i && req_ready_i;
  assign beat_take_o  = wr_valid_i && wr_ready_i;
  assign beat_index_o = beat_q;
  assign beat_addr_o  = addr_q[data_q[PTR_W-2:0]];
  assign beat_total_o = beats_q[data_q[PTR_W-2:0]];
  assign done_addr_o  = addr_q[resp_q[PTR_W-2:0]];
  assign beat_last    = beat_q + 1'b1 == beat_total_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q  <= '0;
      data_q <= '0;
      resp_q <= '0;
      beat_q <= '0;
    end else begin
      if (req_take_o) acc_q <= acc_q + 1'b1;
      if (beat_take_o) begin
        beat_q <= beat_last ? '0 : beat_q + 1'b1;
        if (beat_last) data_q <= data_q + 1'b1;
      end
      if (done_valid_i) resp_q <= resp_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_take_o) begin
      addr_q[acc_q[PTR_W-2:0]]  <= req_addr_i[KEEP_W-1:0];
      beats_q[acc_q[PTR_W-2:0]] <= COUNT_W'(req_beats_i);
    end
  end

  // ==========================================================================
  // Bus behaviour
  // ==========================================================================

  // Ready and the response latency are free, within AXI order: data only for
  // an accepted request, a response only after the last beat of its burst.
  `CFY_FV_ASSUME(m_req_room, !req_ready_i || !full)
  `CFY_FV_ASSUME(m_data_after_req, !wr_ready_i || data_open)
  `CFY_FV_ASSUME(m_resp_after_data, !done_valid_i || resp_open)

endmodule
