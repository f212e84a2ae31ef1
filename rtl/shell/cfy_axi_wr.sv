// ============================================================================
// cfy_axi_wr.sv : AXI4 write engine with per-requester ports
// ============================================================================

`include "cfy_assert.svh"

module cfy_axi_wr
  import cfy_pkg::*;
#(
    parameter  int unsigned                           PORTS   = 3,
    parameter  logic        [PORTS-1:0][AXI_ID_W-1:0] PORT_ID = '0,
    parameter  int unsigned                           BURSTS  = 4,
    parameter  int unsigned                           ORDER   = 8,
    localparam int unsigned                           BEATS_W = 9,
    localparam int unsigned                           PORT_W  = (PORTS > 1) ? $clog2(PORTS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // requests
    input  logic [PORTS-1:0]                 req_valid_i,
    output logic [PORTS-1:0]                 req_ready_o,
    input  logic [PORTS-1:0][AXI_ADDR_W-1:0] req_addr_i,
    input  logic [PORTS-1:0][   BEATS_W-1:0] req_beats_i,

    // write data per port, whole beats in request order
    input  logic [PORTS-1:0]                 wr_valid_i,
    output logic [PORTS-1:0]                 wr_ready_o,
    input  logic [PORTS-1:0][AXI_DATA_W-1:0] wr_data_i,

    // one pulse per request after its last response
    output logic [PORTS-1:0] done_valid_o,
    output logic [PORTS-1:0] done_error_o,

    // AXI4 write channels
    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o
);

  localparam int unsigned BURST_W = 5;
  localparam int unsigned PAGE_W = 8;
  localparam int unsigned ORDER_W = PORT_W + 4;

  `CFY_ELAB_ASSERT(g_ports_chk, PORTS >= 1 && PORTS <= 16, "cfy_axi_wr: PORTS must be 1 to 16")

  // ==========================================================================
  // Burst splitting
  // ==========================================================================

  logic [     PORTS-1:0]                 busy_q;
  logic [     PORTS-1:0]                 fresh_q;
  logic [     PORTS-1:0][AXI_ADDR_W-1:0] addr_q;
  logic [     PORTS-1:0][   BEATS_W-1:0] left_q;
  logic [     PORTS-1:0][   BURST_W-1:0] blen_q;
  logic [     PORTS-1:0]                 track_ready;
  logic [     PORTS-1:0]                 arb_req;
  logic [     PORTS-1:0]                 arb_gnt;
  logic [    PORT_W-1:0]                 arb_idx;
  logic                                  order_ready;
  logic                                  aw_load;
  logic                                  aw_accept;

  // AW register
  logic                                  awvalid_q;
  logic [  AXI_ID_W-1:0]                 awid_q;
  logic [AXI_ADDR_W-1:0]                 awaddr_q;
  logic [ AXI_LEN_W-1:0]                 awlen_q;

  assign aw_load   = !awvalid_q || m_axi_awready_i;
  assign aw_accept = aw_load && |arb_gnt;

  for (genvar p = 0; p < PORTS; p++) begin : g_split
    logic [BEATS_W-1:0] to_page;
    logic [BEATS_W-1:0] len_cap;
    logic [BURST_W-1:0] len_next;
    logic               granted;

    assign to_page        = BEATS_W'(1 << PAGE_W) - BEATS_W'(addr_q[p][11:4]);
    assign len_cap        = (to_page < BEATS_W'(AXI_BURST_MAX)) ? to_page : BEATS_W'(AXI_BURST_MAX);
    assign len_next       = (left_q[p] < len_cap) ? BURST_W'(left_q[p]) : BURST_W'(len_cap);
    assign granted        = aw_accept && arb_gnt[p];

    assign req_ready_o[p] = !busy_q[p];
    assign arb_req[p]     = busy_q[p] && fresh_q[p] && track_ready[p] && order_ready;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q[p]  <= 1'b0;
        fresh_q[p] <= 1'b0;
        left_q[p]  <= '0;
        blen_q[p]  <= '0;
      end else begin
        fresh_q[p] <= busy_q[p] && !granted;
        blen_q[p]  <= len_next;
        if (req_valid_i[p] && req_ready_o[p]) begin
          busy_q[p] <= 1'b1;
          left_q[p] <= req_beats_i[p];
        end else if (granted) begin
          busy_q[p] <= left_q[p] != BEATS_W'(blen_q[p]);
          left_q[p] <= left_q[p] - BEATS_W'(blen_q[p]);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_valid_i[p] && req_ready_o[p]) addr_q[p] <= req_addr_i[p];
      else if (granted) addr_q[p] <= addr_q[p] + AXI_ADDR_W'({blen_q[p], 4'b0000});
    end

    `CFY_ASSERT(a_req_hs,
                req_valid_i[p] && !req_ready_o[p] |=> req_valid_i[p] && $stable(
                    {req_addr_i[p], req_beats_i[p]}
                ))
    `CFY_ASSERT_NEVER(a_req_zero, req_valid_i[p] && req_ready_o[p] && req_beats_i[p] == '0)
    `CFY_ASSERT_NEVER(a_req_big, req_valid_i[p] && req_beats_i[p] > BEATS_W'(256))
    `CFY_ASSERT(a_wr_hs, wr_valid_i[p] && !wr_ready_o[p] |=> wr_valid_i[p] && $stable(wr_data_i[p]))
  end

  cfy_rr_arb #(
      .N(PORTS)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arb_req),
      .accept_i (aw_accept),
      .gnt_o    (arb_gnt),
      .gnt_idx_o(arb_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_q <= 1'b0;
    end else if (aw_load) begin
      awvalid_q <= |arb_gnt;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load && |arb_gnt) begin
      awid_q   <= PORT_ID[arb_idx];
      awaddr_q <= addr_q[arb_idx];
      awlen_q  <= AXI_LEN_W'(blen_q[arb_idx] - 1'b1);
    end
  end

  assign m_axi_awvalid_o = awvalid_q;
  assign m_axi_awid_o    = awid_q;
  assign m_axi_awaddr_o  = awaddr_q;
  assign m_axi_awlen_o   = awlen_q;
  assign m_axi_awsize_o  = 3'b100;
  assign m_axi_awburst_o = 2'b01;

  // ==========================================================================
  // Write data in AW order
  // ==========================================================================

  logic                       order_valid;
  logic [        ORDER_W-1:0] order_head;
  logic [         PORT_W-1:0] order_port;
  logic [                3:0] order_len;
  logic [                3:0] beat_q;
  logic                       w_in_valid;
  logic                       w_in_ready;
  logic                       w_in_last;
  logic                       w_take;
  logic [       AXI_DATA_W:0] w_out;
  logic [$clog2(ORDER+1)-1:0] order_count_unused;

  // The W order entry is queued with the burst, one cycle before its AW is
  // presented, so W never leads AW by more than the AW register.
  cfy_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(ORDER)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(aw_accept),
      .push_ready_o(order_ready),
      .push_data_i ({arb_idx, 4'(blen_q[arb_idx] - 1'b1)}),
      .pop_valid_o (order_valid),
      .pop_ready_i (w_take && w_in_last),
      .pop_data_o  (order_head),
      .count_o     (order_count_unused)
  );

  assign order_port = order_head[ORDER_W-1:4];
  assign order_len  = order_head[3:0];
  assign w_in_valid = order_valid && wr_valid_i[order_port];
  assign w_in_last  = beat_q == order_len;
  assign w_take     = w_in_valid && w_in_ready;

  always_comb begin
    wr_ready_o = '0;
    wr_ready_o[order_port] = order_valid && w_in_ready;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) beat_q <= '0;
    else if (w_take) beat_q <= w_in_last ? 4'd0 : beat_q + 4'd1;
  end

  cfy_skid #(
      .WIDTH(AXI_DATA_W + 1)
  ) u_w_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_in_valid),
      .in_ready_o (w_in_ready),
      .in_data_i  ({wr_data_i[order_port], w_in_last}),
      .out_valid_o(m_axi_wvalid_o),
      .out_ready_i(m_axi_wready_i),
      .out_data_o (w_out)
  );

  assign m_axi_wdata_o = w_out[AXI_DATA_W:1];
  assign m_axi_wlast_o = w_out[0];
  assign m_axi_wstrb_o = '1;

  // ==========================================================================
  // Write responses
  // ==========================================================================

  logic                bready_q;
  logic                bvalid_q;
  logic [AXI_ID_W-1:0] bid_q;
  logic                berr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q <= 1'b0;
      bvalid_q <= 1'b0;
      bid_q    <= '0;
      berr_q   <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      bvalid_q <= m_axi_bvalid_i && bready_q;
      if (m_axi_bvalid_i && bready_q) begin
        bid_q  <= m_axi_bid_i;
        berr_q <= m_axi_bresp_i[1];
      end
    end
  end

  assign m_axi_bready_o = bready_q;

  // EXOKAY is taken as OKAY
  logic bresp_unused;
  assign bresp_unused = m_axi_bresp_i[0];

  logic [PORTS-1:0] b_hit;

  for (genvar p = 0; p < PORTS; p++) begin : g_resp
    logic track_valid;
    logic track_last;
    logic err_q;
    logic done_q;
    logic done_err_q;
    logic [$clog2(BURSTS+1)-1:0] track_count_unused;

    assign b_hit[p] = bvalid_q && (bid_q == PORT_ID[p]);

    // final-burst flags in AW order
    cfy_fifo #(
        .WIDTH(1),
        .DEPTH(BURSTS)
    ) u_track (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(aw_accept && arb_gnt[p]),
        .push_ready_o(track_ready[p]),
        .push_data_i (left_q[p] == BEATS_W'(blen_q[p])),
        .pop_valid_o (track_valid),
        .pop_ready_i (b_hit[p]),
        .pop_data_o  (track_last),
        .count_o     (track_count_unused)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        err_q      <= 1'b0;
        done_q     <= 1'b0;
        done_err_q <= 1'b0;
      end else begin
        done_q <= b_hit[p] && track_last;
        if (b_hit[p]) begin
          err_q      <= track_last ? 1'b0 : (err_q || berr_q);
          done_err_q <= err_q || berr_q;
        end
      end
    end

    assign done_valid_o[p] = done_q;
    assign done_error_o[p] = done_err_q;

    `CFY_ASSERT_NEVER(a_unexpected_resp, b_hit[p] && !track_valid)
  end

  // ==========================================================================
  // Protocol checks
  // ==========================================================================

  `CFY_ASSERT_STABLE_HS(a_aw_hs, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awid_o, m_axi_awaddr_o,
                                                                    m_axi_awlen_o})
  `CFY_ASSERT_STABLE_HS(a_w_hs, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wlast_o})
  `CFY_ASSERT_NEVER(a_aw_len, m_axi_awvalid_o && m_axi_awlen_o >= AXI_LEN_W'(AXI_BURST_MAX))
  `CFY_ASSERT_NEVER(
      a_aw_page, m_axi_awvalid_o && ({1'b0, m_axi_awaddr_o[11:4]} + {1'b0, m_axi_awlen_o}) > 9'd255)
  `CFY_ASSERT_NEVER(a_aw_align, m_axi_awvalid_o && m_axi_awaddr_o[3:0] != 4'd0)
  `CFY_ASSERT_NEVER(a_bid_unknown, bvalid_q && !(|b_hit))
  `CFY_ASSERT_NEVER(a_w_early, w_take && beat_q > order_len)
  `CFY_ASSERT_KNOWN(a_ctrl_known, {m_axi_awvalid_o, m_axi_wvalid_o, m_axi_bready_o, done_valid_o})

endmodule
