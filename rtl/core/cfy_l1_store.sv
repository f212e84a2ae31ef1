// ============================================================================
// cfy_l1_store.sv : pre-computed level-1 message store
// ============================================================================

`include "cfy_assert.svh"

module cfy_l1_store
  import cfy_pkg::*;
#(
    parameter  int unsigned LANE_COUNT = 32,
    parameter  int unsigned ROWS       = 16,
    localparam int unsigned ROW_W      = $clog2(ROWS),
    localparam int unsigned ENTRY_W    = 3 * L1_W
) (
    input logic clk_i,
    input logic rst_ni,

    // pre-computation writes, 16 pairs each
    input logic      wr_valid_i,
    input l1_write_t wr_i,

    // two rows per read, lower and upper half of the node
    input  logic                               re_i,
    input  logic [     ROW_W-1:0]              lo_row_i,
    input  logic [     ROW_W-1:0]              hi_row_i,
    output logic [LANE_COUNT-1:0][ENTRY_W-1:0] lo_o,
    output logic [LANE_COUNT-1:0][ENTRY_W-1:0] hi_o
);

  localparam int unsigned HALF_LANES = LANE_COUNT / 2;
  localparam int unsigned LANE_W = $clog2(LANE_COUNT);

  logic [ROW_W-1:0] wr_row;
  logic             wr_half;

  assign wr_row  = wr_i.base[LANE_W+:ROW_W];
  assign wr_half = wr_i.base[LANE_W-1];

  for (genvar j = 0; j < LANE_COUNT; j++) begin : g_lane
    logic                            we;
    logic [ENTRY_W-1:0]              wdata;
    logic [        1:0]              re;
    logic [        1:0][  ROW_W-1:0] raddr;
    logic [        1:0][ENTRY_W-1:0] rdata;

    // Entry layout: f1, g0, g1 from the most significant end
    assign we    = wr_valid_i && (wr_half == 1'(j / HALF_LANES));
    assign wdata = {wr_i.f[j % HALF_LANES], wr_i.g0[j % HALF_LANES], wr_i.g1[j % HALF_LANES]};
    assign re    = {2{re_i}};
    assign raddr = {hi_row_i, lo_row_i};

    cfy_lane_ram #(
        .WIDTH   (ENTRY_W),
        .DEPTH   (ROWS),
        .NREAD   (2),
        .REG_READ(1'b1)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (we),
        .waddr_i(wr_row),
        .wdata_i(wdata),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );

    assign lo_o[j] = rdata[0];
    assign hi_o[j] = rdata[1];
  end

  `CFY_ASSERT(a_base_aligned, wr_valid_i |-> wr_i.base[LANE_W-2:0] == '0)
  `CFY_ASSERT_KNOWN(a_wr_known, wr_valid_i)
  `CFY_ASSERT_NEVER(a_wr_rd_overlap, wr_valid_i && re_i)

  logic unused_base;
  assign unused_base = ^wr_i.base[LANE_W-2:0];

endmodule
