// ============================================================================
// cfy_axi_rd.sv : AXI4 read engine with per-requester ports
// ============================================================================

`include "cfy_assert.svh"

module cfy_axi_rd
  import cfy_pkg::*;
#(
    parameter  int unsigned PORTS              = 4,
    parameter  int unsigned DEPTHS     [PORTS] = '{default: 16},
    parameter  int unsigned BURSTS             = 4,
    parameter  int unsigned PORT_BURSTS[PORTS] = '{default: BURSTS},
    localparam int unsigned BEATS_W            = 9,
    localparam int unsigned PORT_W             = (PORTS > 1) ? $clog2(PORTS) : 1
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

  // Buffer regions, one per port, in port order
  function automatic int unsigned depth_sum(int unsigned ports);
    int unsigned sum = 0;
    for (int unsigned i = 0; i < ports; i++) sum += DEPTHS[i];
    return sum;
  endfunction

  function automatic int unsigned depth_max();
    int unsigned dmax = 0;
    for (int unsigned i = 0; i < PORTS; i++) dmax = (DEPTHS[i] > dmax) ? DEPTHS[i] : dmax;
    return dmax;
  endfunction

  localparam int unsigned ENTRY_W = AXI_DATA_W + 2;
  localparam int unsigned BURST_W = 5;
  localparam int unsigned PAGE_W = 8;
  localparam int unsigned TOTAL = depth_sum(PORTS);
  localparam int unsigned RAM_AW = $clog2(TOTAL);
  localparam int unsigned CREDIT_W = $clog2(depth_max() + 1);
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_CW = $clog2(OUT_DEPTH + 1);

  `CFY_ELAB_ASSERT(g_ports_chk, PORTS >= 1 && PORTS <= 16, "cfy_axi_rd: PORTS must be 1 to 16")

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
  logic [     PORTS-1:0]                 ram_rd_gnt;
  logic [     PORTS-1:0]                 bypass;

  // AR register
  logic                                  arvalid_q;
  logic [  AXI_ID_W-1:0]                 arid_q;
  logic [AXI_ADDR_W-1:0]                 araddr_q;
  logic [ AXI_LEN_W-1:0]                 arlen_q;

  assign ar_load   = !arvalid_q || m_axi_arready_i;
  assign ar_accept = ar_load && |arb_gnt;

  for (genvar p = 0; p < PORTS; p++) begin : g_split
    localparam int unsigned BLEN_MAX = (DEPTHS[p] < AXI_BURST_MAX) ? DEPTHS[p] : AXI_BURST_MAX;

    logic [BEATS_W-1:0] to_page;
    logic [BEATS_W-1:0] len_cap;
    logic [BURST_W-1:0] len_next;
    logic               granted;

    // beats up to the next 4 KB boundary
    assign to_page = BEATS_W'(1 << PAGE_W) - BEATS_W'(addr_q[p][11:4]);
    assign len_cap = (to_page < BEATS_W'(BLEN_MAX)) ? to_page : BEATS_W'(BLEN_MAX);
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

    // Credits count free entries of the port's region and are taken before
    // AR, so read data is always accepted and one slow requester can never
    // stall the shared R channel.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[p] <= CREDIT_W'(DEPTHS[p]);
      end else begin
        credit_q[p] <= credit_q[p] - (granted ? CREDIT_W'(blen_q[p]) : '0) +
                       CREDIT_W'(ram_rd_gnt[p]) + CREDIT_W'(bypass[p]);
      end
    end

    `CFY_ASSERT(a_req_hs,
                req_valid_i[p] && !req_ready_o[p] |=> req_valid_i[p] && $stable(
                    {req_addr_i[p], req_beats_i[p]}
                ))
    `CFY_ASSERT_NEVER(a_req_zero, req_valid_i[p] && req_ready_o[p] && req_beats_i[p] == '0)
    `CFY_ASSERT_NEVER(a_req_big, req_valid_i[p] && req_beats_i[p] > BEATS_W'(256))
    `CFY_ASSERT(a_credit_range, credit_q[p] <= CREDIT_W'(DEPTHS[p]))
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

  // ==========================================================================
  // Shared buffer
  // ==========================================================================

  // Every port owns a region of DEPTHS[p] entries in one RAM, written in R
  // order and read out in the same order into a two-entry output stage. The
  // RAM read port serves, round robin, only ports whose stage has room, so a
  // stalled consumer holds its own region and nothing else. A beat for an
  // empty region goes straight to the stage when it has room, so that a
  // consumer that keeps up sees no RAM latency.
  logic [  PORTS-1:0]             hit;
  logic [  PORTS-1:0]             ram_hit;
  logic [  PORTS-1:0]             track_last;
  logic [  PORTS-1:0]             ram_rd_req;
  logic [  PORTS-1:0][RAM_AW-1:0] port_waddr;
  logic [  PORTS-1:0][RAM_AW-1:0] port_raddr;
  logic [ PORT_W-1:0]             ram_rd_idx;
  logic                           ram_we;
  logic                           ram_re;
  logic [ RAM_AW-1:0]             ram_waddr;
  logic [ RAM_AW-1:0]             ram_raddr;
  logic [ENTRY_W-1:0]             ram_wdata;
  logic [ENTRY_W-1:0]             ram_rdata;
  logic [  PORTS-1:0]             rd_pend_q;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    localparam int unsigned D = DEPTHS[p];
    localparam int unsigned PW = $clog2(D);
    localparam int unsigned BASE = depth_sum(p);

    logic                                track_valid;
    logic [                      PW-1:0] wptr_q;
    logic [                      PW-1:0] rptr_q;
    logic [                CREDIT_W-1:0] stored_q;
    logic                                out_ready;
    logic [                 ENTRY_W-1:0] out_data;
    logic [                  OUT_CW-1:0] out_count;
    logic                                beat_pop;
    logic [$clog2(PORT_BURSTS[p]+1)-1:0] track_count_unused;

    `CFY_ELAB_ASSERT(g_depth_chk, D >= 2 && (D & (D - 1)) == 0,
                     "cfy_axi_rd: every DEPTHS entry must be a power of two >= 2")

    assign hit[p] = rvalid_q && (rid_q == AXI_ID_W'(p));

    // final-burst flags in AR order
    cfy_fifo #(
        .WIDTH(1),
        .DEPTH(PORT_BURSTS[p])
    ) u_track (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(ar_accept && arb_gnt[p]),
        .push_ready_o(track_ready[p]),
        .push_data_i (left_q[p] == BEATS_W'(blen_q[p])),
        .pop_valid_o (track_valid),
        .pop_ready_i (hit[p] && rlast_q),
        .pop_data_o  (track_last[p]),
        .count_o     (track_count_unused)
    );

    // Region pointers
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wptr_q   <= '0;
        rptr_q   <= '0;
        stored_q <= '0;
      end else begin
        if (ram_hit[p]) wptr_q <= wptr_q + 1'b1;
        if (ram_rd_gnt[p]) rptr_q <= rptr_q + 1'b1;
        stored_q <= stored_q + CREDIT_W'(ram_hit[p]) - CREDIT_W'(ram_rd_gnt[p]);
      end
    end

    assign port_waddr[p] = RAM_AW'(BASE) + RAM_AW'(wptr_q);
    assign port_raddr[p] = RAM_AW'(BASE) + RAM_AW'(rptr_q);

    // A read is asked for when its data will find room in the stage, counting
    // the read still in the RAM and the pop of this cycle.
    assign bypass[p] = hit[p] && stored_q == '0 && !rd_pend_q[p] && out_count < OUT_CW'(OUT_DEPTH);
    assign ram_hit[p] = hit[p] && !bypass[p];

    assign beat_pop = rd_valid_o[p] && rd_ready_i[p];
    assign ram_rd_req[p] = stored_q != '0 &&
                           (OUT_CW'(out_count) + OUT_CW'(rd_pend_q[p]) < OUT_CW'(OUT_DEPTH) || beat_pop);

    cfy_fifo #(
        .WIDTH        (ENTRY_W),
        .DEPTH        (OUT_DEPTH),
        .CHECK_PUSH_HS(1'b0)
    ) u_out (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(rd_pend_q[p] || bypass[p]),
        .push_ready_o(out_ready),
        .push_data_i (bypass[p] ? ram_wdata : ram_rdata),
        .pop_valid_o (rd_valid_o[p]),
        .pop_ready_i (rd_ready_i[p]),
        .pop_data_o  (out_data),
        .count_o     (out_count)
    );

    assign rd_data_o[p]  = out_data[ENTRY_W-1:2];
    assign rd_error_o[p] = out_data[1];
    assign rd_last_o[p]  = out_data[0];

    `CFY_ASSERT_NEVER(a_region_overflow, ram_hit[p] && stored_q == CREDIT_W'(D))
    `CFY_ASSERT_NEVER(a_bypass_order, bypass[p] && (ram_rd_gnt[p] || rd_pend_q[p]))
    `CFY_ASSERT(a_stored_range, stored_q <= CREDIT_W'(D))
    `CFY_ASSERT(a_space_held, 32'(credit_q[p]) + 32'(stored_q) <= D)
    `CFY_ASSERT_NEVER(a_out_overflow, (rd_pend_q[p] || bypass[p]) && !out_ready)
    `CFY_ASSERT_NEVER(a_unexpected_beat, hit[p] && !track_valid)
    `CFY_COVER(c_region_full, stored_q == CREDIT_W'(D))
    `CFY_COVER(c_bypass, bypass[p])
    `CFY_COVER(c_through_ram, ram_hit[p])
  end

  // RAM read arbitration
  cfy_rr_arb #(
      .N(PORTS)
  ) u_rd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ram_rd_req),
      .accept_i (ram_re),
      .gnt_o    (ram_rd_gnt),
      .gnt_idx_o(ram_rd_idx)
  );

  assign ram_re    = |ram_rd_req;
  assign ram_raddr = port_raddr[ram_rd_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rd_pend_q <= '0;
    else rd_pend_q <= ram_rd_gnt;
  end

  // RAM write in R order
  always_comb begin
    ram_waddr = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (ram_hit[p]) ram_waddr = port_waddr[p];
    end
  end

  assign ram_we    = |ram_hit;
  assign ram_wdata = {rdata_q, rerr_q, rlast_q && |(hit & track_last)};

  cfy_ram_1r1w #(
      .WIDTH      (ENTRY_W),
      .DEPTH      (TOTAL),
      .RDW_ALLOWED(1'b0)
  ) u_buf (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  `CFY_COVER(c_read_contention, |(ram_rd_req & (ram_rd_req - 1'b1)))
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
