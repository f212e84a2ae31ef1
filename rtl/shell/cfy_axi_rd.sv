// ============================================================================
// cfy_axi_rd.sv : AXI4 read engine with per-requester ports
// ============================================================================

`include "cfy_assert.svh"

module cfy_axi_rd
  import cfy_pkg::*;
#(
    parameter  int unsigned PORTS     = 4,
    parameter  int unsigned BUF_DEPTH = 16,
    parameter  int unsigned BURSTS    = 4,
    localparam int unsigned BEATS_W   = 9,
    localparam int unsigned CREDIT_W  = $clog2(BUF_DEPTH + 1),
    localparam int unsigned PORT_W    = (PORTS > 1) ? $clog2(PORTS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // requests, port p reads with ID p
    input  logic [PORTS-1:0]                 req_valid_i,
    output logic [PORTS-1:0]                 req_ready_o,
    input  logic [PORTS-1:0][AXI_ADDR_W-1:0] req_addr_i,
    input  logic [PORTS-1:0][   BEATS_W-1:0] req_beats_i,

    // read data per port
    output logic [PORTS-1:0]                 rd_valid_o,
    input  logic [PORTS-1:0]                 rd_ready_i,
    output logic [PORTS-1:0][AXI_DATA_W-1:0] rd_data_o,
    output logic [PORTS-1:0]                 rd_last_o,
    output logic [PORTS-1:0]                 rd_error_o,

    // AXI4 read channels
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o
);

  localparam int unsigned ENTRY_W = AXI_DATA_W + 2;
  localparam int unsigned BURST_W = 5;
  localparam int unsigned PAGE_W = 8;

  `CFY_ELAB_ASSERT(g_ports_chk, PORTS >= 1 && PORTS <= 16, "cfy_axi_rd: PORTS must be 1 to 16")
  `CFY_ELAB_ASSERT(g_depth_chk, BUF_DEPTH >= AXI_BURST_MAX,
                   "cfy_axi_rd: BUF_DEPTH must hold one full burst")

  // ==========================================================================
  // Burst splitting
  // ==========================================================================

  logic [     PORTS-1:0]                 busy_q;
  logic [     PORTS-1:0]                 fresh_q;
  logic [     PORTS-1:0][AXI_ADDR_W-1:0] addr_q;
  logic [     PORTS-1:0][   BEATS_W-1:0] left_q;
  logic [     PORTS-1:0][   BURST_W-1:0] blen_q;
  logic [     PORTS-1:0][  CREDIT_W-1:0] credit_q;
  logic [     PORTS-1:0]                 track_ready;
  logic [     PORTS-1:0]                 arb_req;
  logic [     PORTS-1:0]                 arb_gnt;
  logic [    PORT_W-1:0]                 arb_idx;
  logic                                  ar_load;
  logic                                  ar_accept;
  logic [     PORTS-1:0]                 beat_pop;

  // AR register
  logic                                  arvalid_q;
  logic [  AXI_ID_W-1:0]                 arid_q;
  logic [AXI_ADDR_W-1:0]                 araddr_q;
  logic [ AXI_LEN_W-1:0]                 arlen_q;

  assign ar_load   = !arvalid_q || m_axi_arready_i;
  assign ar_accept = ar_load && |arb_gnt;

  for (genvar p = 0; p < PORTS; p++) begin : g_split
    logic [BEATS_W-1:0] to_page;
    logic [BEATS_W-1:0] len_cap;
    logic [BURST_W-1:0] len_next;
    logic               granted;

    // beats up to the next 4 KB boundary
    assign to_page = BEATS_W'(1 << PAGE_W) - BEATS_W'(addr_q[p][11:4]);
    assign len_cap = (to_page < BEATS_W'(AXI_BURST_MAX)) ? to_page : BEATS_W'(AXI_BURST_MAX);
    assign len_next = (left_q[p] < len_cap) ? BURST_W'(left_q[p]) : BURST_W'(len_cap);
    assign granted = ar_accept && arb_gnt[p];

    assign req_ready_o[p] = !busy_q[p];
    assign arb_req[p]     = busy_q[p] && fresh_q[p] && track_ready[p] &&
                            (credit_q[p] >= CREDIT_W'(blen_q[p]));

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

    // Credits count free buffer entries, so read data is always accepted and
    // one slow requester can never stall the shared R channel.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[p] <= CREDIT_W'(BUF_DEPTH);
      end else begin
        credit_q[p] <= credit_q[p] - (granted ? CREDIT_W'(blen_q[p]) : '0) + CREDIT_W'(beat_pop[p]);
      end
    end

    `CFY_ASSERT(a_req_hs,
                req_valid_i[p] && !req_ready_o[p] |=> req_valid_i[p] && $stable(
                    {req_addr_i[p], req_beats_i[p]}
                ))
    `CFY_ASSERT_NEVER(a_req_zero, req_valid_i[p] && req_ready_o[p] && req_beats_i[p] == '0)
    `CFY_ASSERT_NEVER(a_req_big, req_valid_i[p] && req_beats_i[p] > BEATS_W'(256))
    `CFY_ASSERT(a_credit_range, credit_q[p] <= CREDIT_W'(BUF_DEPTH))
  end

  cfy_rr_arb #(
      .N(PORTS)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arb_req),
      .accept_i (ar_accept),
      .gnt_o    (arb_gnt),
      .gnt_idx_o(arb_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arvalid_q <= 1'b0;
    end else if (ar_load) begin
      arvalid_q <= |arb_gnt;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load && |arb_gnt) begin
      arid_q   <= AXI_ID_W'(arb_idx);
      araddr_q <= addr_q[arb_idx];
      arlen_q  <= AXI_LEN_W'(blen_q[arb_idx] - 1'b1);
    end
  end

  assign m_axi_arvalid_o = arvalid_q;
  assign m_axi_arid_o    = arid_q;
  assign m_axi_araddr_o  = araddr_q;
  assign m_axi_arlen_o   = arlen_q;
  assign m_axi_arsize_o  = 3'b100;
  assign m_axi_arburst_o = 2'b01;

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic                  rready_q;
  logic                  rvalid_q;
  logic [  AXI_ID_W-1:0] rid_q;
  logic [AXI_DATA_W-1:0] rdata_q;
  logic                  rerr_q;
  logic                  rlast_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
      rvalid_q <= 1'b0;
      rid_q    <= '0;
      rerr_q   <= 1'b0;
      rlast_q  <= 1'b0;
    end else begin
      rready_q <= 1'b1;
      rvalid_q <= m_axi_rvalid_i && rready_q;
      if (m_axi_rvalid_i && rready_q) begin
        rid_q   <= m_axi_rid_i;
        rerr_q  <= m_axi_rresp_i[1];
        rlast_q <= m_axi_rlast_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i && rready_q) rdata_q <= m_axi_rdata_i;
  end

  assign m_axi_rready_o = rready_q;

  // EXOKAY is taken as OKAY
  logic rresp_unused;
  assign rresp_unused = m_axi_rresp_i[0];

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic                           hit;
    logic                           track_valid;
    logic                           track_last;
    logic                           buf_ready;
    logic [            ENTRY_W-1:0] buf_out;
    logic [   $clog2(BURSTS+1)-1:0] track_count_unused;
    logic [$clog2(BUF_DEPTH+1)-1:0] buf_count_unused;

    assign hit = rvalid_q && (rid_q == AXI_ID_W'(p));

    // final-burst flags in AR order
    cfy_fifo #(
        .WIDTH(1),
        .DEPTH(BURSTS)
    ) u_track (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(ar_accept && arb_gnt[p]),
        .push_ready_o(track_ready[p]),
        .push_data_i (left_q[p] == BEATS_W'(blen_q[p])),
        .pop_valid_o (track_valid),
        .pop_ready_i (hit && rlast_q),
        .pop_data_o  (track_last),
        .count_o     (track_count_unused)
    );

    cfy_fifo #(
        .WIDTH        (ENTRY_W),
        .DEPTH        (BUF_DEPTH),
        .CHECK_PUSH_HS(1'b0)
    ) u_buf (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(hit),
        .push_ready_o(buf_ready),
        .push_data_i ({rdata_q, rerr_q, rlast_q && track_last}),
        .pop_valid_o (rd_valid_o[p]),
        .pop_ready_i (rd_ready_i[p]),
        .pop_data_o  (buf_out),
        .count_o     (buf_count_unused)
    );

    assign beat_pop[p]   = rd_valid_o[p] && rd_ready_i[p];
    assign rd_data_o[p]  = buf_out[ENTRY_W-1:2];
    assign rd_error_o[p] = buf_out[1];
    assign rd_last_o[p]  = buf_out[0];

    `CFY_ASSERT_NEVER(a_buf_overflow, hit && !buf_ready)
    `CFY_ASSERT_NEVER(a_unexpected_beat, hit && !track_valid)
  end

  // ==========================================================================
  // Protocol checks
  // ==========================================================================

  `CFY_ASSERT_STABLE_HS(a_ar_hs, m_axi_arvalid_o, m_axi_arready_i, {m_axi_arid_o, m_axi_araddr_o,
                                                                    m_axi_arlen_o})
  `CFY_ASSERT_NEVER(a_ar_len, m_axi_arvalid_o && m_axi_arlen_o >= AXI_LEN_W'(AXI_BURST_MAX))
  `CFY_ASSERT_NEVER(
      a_ar_page, m_axi_arvalid_o && ({1'b0, m_axi_araddr_o[11:4]} + {1'b0, m_axi_arlen_o}) > 9'd255)
  `CFY_ASSERT_NEVER(a_ar_align, m_axi_arvalid_o && m_axi_araddr_o[3:0] != 4'd0)
  `CFY_ASSERT_NEVER(a_rid_range,
                    m_axi_rvalid_i && m_axi_rready_o && m_axi_rid_i >= AXI_ID_W'(PORTS))
  `CFY_ASSERT_KNOWN(a_ctrl_known, {m_axi_arvalid_o, m_axi_rready_o, rd_valid_o, req_ready_o})

endmodule
