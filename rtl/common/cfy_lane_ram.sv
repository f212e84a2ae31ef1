// Per-lane flop array: one write port and NREAD independent read ports, each
// with its own address, for arrays that need an address per lane (one
// instance per lane). Read mode by REG_READ:
//   0: combinational, rdata_o[i] = mem[raddr_i[i]] in the same cycle;
//      re_i[i] only qualifies the address assertion.
//   1: registered, a read (re_i[i]) at cycle t returns data at t+1;
//      rdata_o[i] holds otherwise.
// A read of the address being written returns the OLD data in both modes.
// Storage and read registers are deliberately not reset (data only); rst_ni
// feeds the assertions only.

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

  `CFY_ASSERT_KNOWN(a_we_known, we_i)
  `CFY_ASSERT(a_waddr_known, we_i |-> !$isunknown(waddr_i))
  `CFY_ASSERT(a_waddr_range, we_i |-> 32'(waddr_i) < DEPTH)

endmodule
