// ============================================================================
// cfy_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

`include "cfy_assert.svh"

module cfy_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    parameter bit RDW_ALLOWED = 1'b1,
    parameter int unsigned MIN_UTIL_PCT = 50,
    parameter int unsigned MAX_MACROS = 64,
    parameter int unsigned FLOP_BITS_MAX = 4096,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             we_i,
    input logic [   AW-1:0] waddr_i,
    input logic [WIDTH-1:0] wdata_i,

    input  logic             re_i,
    input  logic [   AW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  `CFY_ELAB_ASSERT(
      g_param_chk, WIDTH >= 1 && DEPTH >= 2 && MIN_UTIL_PCT <= 100 && MAX_MACROS >= 1,
      "cfy_ram_1r1w: need WIDTH >= 1, DEPTH >= 2, MIN_UTIL_PCT <= 100, MAX_MACROS >= 1")

  // Arrays of up to FLOP_BITS_MAX bits stay in flops, also with macros
`ifdef CFY_ASAP7_MACROS
  localparam bit HAVE_MACROS = 1'b1;
`else
  localparam bit HAVE_MACROS = 1'b0;
`endif
  localparam bit USE_MACROS = HAVE_MACROS && 64'(WIDTH) * 64'(DEPTH) > 64'(FLOP_BITS_MAX);

  // ==========================================================================
  // Flop array
  // ==========================================================================

  // A read of the address being written returns the old data, as the
  // macros do, and RDW_ALLOWED = 0 makes that case an assertion failure.
  if (!USE_MACROS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) mem_q[waddr_i] <= wdata_i;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) rdata_q <= mem_q[raddr_i];
    end

    assign rdata_o = rdata_q;
  end

`ifdef CFY_ASAP7_MACROS

  // ==========================================================================
  // Macro tiling
  // ==========================================================================

  // ASAP7 fakeregfile shapes (depth, width, LEF size in nm)
  localparam int NMAC = 3;
  localparam int unsigned MAC_D[NMAC] = '{64, 128, 32};
  localparam int unsigned MAC_W[NMAC] = '{64, 64, 46};
  localparam int unsigned MAC_XNM[NMAC] = '{8360, 8360, 6080};
  localparam int unsigned MAC_YNM[NMAC] = '{28000, 33600, 16800};

  function automatic int unsigned cdiv(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // Tiling of least area, as in cfy_ram_1p
  function automatic int pick_macro();
    int best = 0;
    longint unsigned best_cost = 0;
    for (int i = 0; i < NMAC; i++) begin
      longint unsigned n = 64'(cdiv(WIDTH, MAC_W[i])) * 64'(cdiv(DEPTH, MAC_D[i]));
      longint unsigned cost = n * 64'(MAC_XNM[i] + 2000) * 64'(MAC_YNM[i] + 2000);
      if (i == 0 || cost < best_cost) begin
        best = i;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  if (USE_MACROS) begin : g_macros
    localparam int SEL = pick_macro();
    localparam int unsigned MD = MAC_D[SEL];
    localparam int unsigned MW = MAC_W[SEL];
    localparam int unsigned MAW = $clog2(MD);
    localparam int unsigned NW = cdiv(WIDTH, MW);
    localparam int unsigned ND = cdiv(DEPTH, MD);
    localparam int unsigned UTIL_PCT = 32'((64'(100) * WIDTH * DEPTH) / (64'(NW) * ND * MW * MD));

    if (UTIL_PCT < MIN_UTIL_PCT || NW * ND > MAX_MACROS) begin : g_unsupported
      $error(
          "cfy_ram_1r1w: %0dx%0d has no fakeregfile tiling (best %0d x fakeregfile_%0dx%0d, %0d%% used)",
          DEPTH,
          WIDTH,
          NW * ND,
          MD,
          MW,
          UTIL_PCT
      );
    end

    logic [NW*MW-1:0] wd_pad;
    logic [ND-1:0][NW*MW-1:0] rd_bank;
    logic [ND-1:0] bank_re, bank_we;
    logic [MAW-1:0] mac_raddr, mac_waddr;

    assign wd_pad = (NW * MW)'(wdata_i);

    if (ND == 1) begin : g_one_bank
      assign bank_re[0] = re_i;
      assign bank_we[0] = we_i;
      assign mac_raddr = MAW'(raddr_i);
      assign mac_waddr = MAW'(waddr_i);
      assign rdata_o = rd_bank[0][WIDTH-1:0];
    end else begin : g_banks
      localparam int unsigned BW = AW - MAW;
      logic [BW-1:0] rbank, wbank, rbank_q;
      assign rbank = raddr_i[AW-1:MAW];
      assign wbank = waddr_i[AW-1:MAW];
      assign mac_raddr = raddr_i[MAW-1:0];
      assign mac_waddr = waddr_i[MAW-1:0];
      for (genvar d = 0; d < ND; d++) begin : g_en
        assign bank_re[d] = re_i && (rbank == BW'(d));
        assign bank_we[d] = we_i && (wbank == BW'(d));
      end
      always_ff @(posedge clk_i) begin
        if (re_i) rbank_q <= rbank;
      end
      assign rdata_o = rd_bank[rbank_q][WIDTH-1:0];
    end

    for (genvar d = 0; d < ND; d++) begin : g_d
      for (genvar w = 0; w < NW; w++) begin : g_w
        logic [MW-1:0] wd, rd;
        assign wd = wd_pad[w*MW+:MW];
        assign rd_bank[d][w*MW+:MW] = rd;
        case (SEL)
          0: begin : g_mac
            fakeregfile_64x64 u_mac (
                .rclk(clk_i),
                .ren_in(bank_re[d]),
                .raddr_in(mac_raddr),
                .rdata_out(rd),
                .wclk(clk_i),
                .wen_in(bank_we[d]),
                .waddr_in(mac_waddr),
                .wdata_in(wd),
                .wmask_in({MW{1'b1}})
            );
          end
          1: begin : g_mac
            fakeregfile_128x64 u_mac (
                .rclk(clk_i),
                .ren_in(bank_re[d]),
                .raddr_in(mac_raddr),
                .rdata_out(rd),
                .wclk(clk_i),
                .wen_in(bank_we[d]),
                .waddr_in(mac_waddr),
                .wdata_in(wd),
                .wmask_in({MW{1'b1}})
            );
          end
          default:
          begin : g_mac
            fakeregfile_32x46 u_mac (
                .rclk(clk_i),
                .ren_in(bank_re[d]),
                .raddr_in(mac_raddr),
                .rdata_out(rd),
                .wclk(clk_i),
                .wen_in(bank_we[d]),
                .waddr_in(mac_waddr),
                .wdata_in(wd),
                .wmask_in({MW{1'b1}})
            );
          end
        endcase
      end
    end

    // Unread padding columns
    if (NW * MW > WIDTH) begin : g_pad_sink
      logic [ND-1:0] unused_pad;
      for (genvar d = 0; d < ND; d++) begin : g_pd
        assign unused_pad[d] = ^rd_bank[d][NW*MW-1:WIDTH];
      end
    end

  end

`endif  // CFY_ASAP7_MACROS

  // Assertions
  `CFY_ASSERT_KNOWN(a_en_known, {re_i, we_i})
  `CFY_ASSERT(a_raddr_known, re_i |-> !$isunknown(raddr_i))
  `CFY_ASSERT(a_waddr_known, we_i |-> !$isunknown(waddr_i))
  `CFY_ASSERT(a_raddr_range, re_i |-> 32'(raddr_i) < DEPTH)
  `CFY_ASSERT(a_waddr_range, we_i |-> 32'(waddr_i) < DEPTH)
  if (!RDW_ALLOWED) begin : g_no_rdw
    `CFY_ASSERT_NEVER(a_no_rdw, re_i && we_i && raddr_i == waddr_i)
  end
  `CFY_COVER(c_rdw, re_i && we_i && raddr_i == waddr_i)

endmodule
