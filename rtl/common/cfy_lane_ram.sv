// ============================================================================
// cfy_lane_ram.sv : flop array with a read address per lane
// ============================================================================

`include "cfy_assert.svh"

module cfy_lane_ram #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned NREAD = 2,
    parameter bit REG_READ = 1'b0,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             we_i,
    input logic [   AW-1:0] waddr_i,
    input logic [WIDTH-1:0] wdata_i,

    input  logic [NREAD-1:0]            re_i,
    input  logic [NREAD-1:0][   AW-1:0] raddr_i,
    output logic [NREAD-1:0][WIDTH-1:0] rdata_o
);

  `CFY_ELAB_ASSERT(g_shape_chk, WIDTH >= 1 && DEPTH >= 2 && NREAD >= 1,
                   "cfy_lane_ram: need WIDTH >= 1, DEPTH >= 2, NREAD >= 1")

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (we_i) mem_q[waddr_i] <= wdata_i;
  end

  // Read ports, old data on a collision
  for (genvar i = 0; i < NREAD; i++) begin : g_rd
    if (REG_READ) begin : g_reg
      logic [WIDTH-1:0] rdata_q;
      always_ff @(posedge clk_i) begin
        if (re_i[i]) rdata_q <= mem_q[raddr_i[i]];
      end
      assign rdata_o[i] = rdata_q;
    end else begin : g_comb
      assign rdata_o[i] = mem_q[raddr_i[i]];
    end
    `CFY_ASSERT(a_raddr_range, re_i[i] |-> 32'(raddr_i[i]) < DEPTH)
  end

  if (!REG_READ) begin : g_re_unused
    logic unused_re;
    assign unused_re = ^re_i;
  end

  // Assertions
  `CFY_ASSERT_KNOWN(a_we_known, we_i)
  `CFY_ASSERT(a_waddr_known, we_i |-> !$isunknown(waddr_i))
  `CFY_ASSERT(a_waddr_range, we_i |-> 32'(waddr_i) < DEPTH)

endmodule
