// ============================================================================
// cfy_ram_1p.sv : one-port RAM wrapper
// ============================================================================

`include "cfy_assert.svh"

module cfy_ram_1p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned MIN_UTIL_PCT = 50,
    parameter int unsigned MAX_MACROS = 64,
    parameter int unsigned FLOP_BITS_MAX = 4096,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             req_i,
    input  logic             we_i,
    input  logic [   AW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  `CFY_ELAB_ASSERT(g_param_chk, WIDTH >= 1 && DEPTH >= 2 && MIN_UTIL_PCT <= 100 && MAX_MACROS >= 1,
                   "cfy_ram_1p: need WIDTH >= 1, DEPTH >= 2, MIN_UTIL_PCT <= 100, MAX_MACROS >= 1")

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

  // Only this array holds the read data past the cycle after a read, so
  // users must not rely on that.
  if (!USE_MACROS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) mem_q[addr_i] <= wdata_i;
        else rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

`ifdef CFY_ASAP7_MACROS

  // ==========================================================================
  // Macro tiling
  // ==========================================================================

  // ASAP7 fakeram7 shapes (depth, width, LEF size in nm)
  localparam int NMAC = 9;
  localparam int unsigned MAC_D[NMAC] = '{256, 256, 256, 64, 64, 64, 64, 128, 2048};
  localparam int unsigned MAC_W[NMAC] = '{32, 34, 256, 21, 25, 28, 256, 64, 39};
  localparam int unsigned MAC_XNM[NMAC] = '{
      8360,
      8930,
      33250,
      5510,
      13110,
      14630,
      33250,
      16720,
      20330
  };
  localparam int unsigned MAC_YNM[NMAC] = '{
      42000,
      42000,
      84000,
      11200,
      6000,
      6000,
      46800,
      21600,
      166600
  };

  function automatic int unsigned cdiv(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // Tiling of least area. Each macro is counted with a 1 um ring, so that
  // many small macros pay for their halos.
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
          "cfy_ram_1p: %0dx%0d has no fakeram7 tiling (best %0d x fakeram7_%0dx%0d, %0d%% used)",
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
    logic [ND-1:0] bank_ce;
    logic [MAW-1:0] mac_addr;

    assign wd_pad = (NW * MW)'(wdata_i);

    if (ND == 1) begin : g_one_bank
      assign bank_ce[0] = req_i;
      assign mac_addr = MAW'(addr_i);
      assign rdata_o = rd_bank[0][WIDTH-1:0];
    end else begin : g_banks
      localparam int unsigned BW = AW - MAW;
      logic [BW-1:0] bank, bank_q;
      assign bank = addr_i[AW-1:MAW];
      assign mac_addr = addr_i[MAW-1:0];
      for (genvar d = 0; d < ND; d++) begin : g_ce
        assign bank_ce[d] = req_i && (bank == BW'(d));
      end
      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) bank_q <= bank;
      end
      assign rdata_o = rd_bank[bank_q][WIDTH-1:0];
    end

    for (genvar d = 0; d < ND; d++) begin : g_d
      for (genvar w = 0; w < NW; w++) begin : g_w
        logic [MW-1:0] wd, rd;
        assign wd = wd_pad[w*MW+:MW];
        assign rd_bank[d][w*MW+:MW] = rd;
        case (SEL)
          0: begin : g_mac
            fakeram7_256x32 u_mac (
                .clk(clk_i),
                .ce_in(bank_ce[d]),
                .we_in(we_i),
                .addr_in(mac_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          1: begin : g_mac
            fakeram7_256x34 u_mac (
                .clk(clk_i),
                .ce_in(bank_ce[d]),
                .we_in(we_i),
                .addr_in(mac_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          2: begin : g_mac
            fakeram7_256x256 u_mac (
                .clk(clk_i),
                .ce_in(bank_ce[d]),
                .we_in(we_i),
                .addr_in(mac_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          3: begin : g_mac
            fakeram7_64x21 u_mac (
                .clk(clk_i),
                .ce_in(bank_ce[d]),
                .we_in(we_i),
                .addr_in(mac_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          4: begin : g_mac
            fakeram7_64x25 u_mac (
                .clk(clk_i),
                .ce_in(bank_ce[d]),
                .we_in(we_i),
                .addr_in(mac_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          5: begin : g_mac
            fakeram7_64x28 u_mac (
                .clk(clk_i),
                .ce_in(bank_ce[d]),
                .we_in(we_i),
                .addr_in(mac_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          6: begin : g_mac
            fakeram7_64x256 u_mac (
                .clk(clk_i),
                .ce_in(bank_ce[d]),
                .we_in(we_i),
                .addr_in(mac_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          7: begin : g_mac
            fakeram7_128x64 u_mac (
                .clk(clk_i),
                .ce_in(bank_ce[d]),
                .we_in(we_i),
                .addr_in(mac_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          default:
          begin : g_mac
            fakeram7_2048x39 u_mac (
                .clk(clk_i),
                .ce_in(bank_ce[d]),
                .we_in(we_i),
                .addr_in(mac_addr),
                .wd_in(wd),
                .rd_out(rd)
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
  `CFY_ASSERT_KNOWN(a_ctrl_known, req_i)
  `CFY_ASSERT(a_addr_known, req_i |-> !$isunknown({we_i, addr_i}))
  `CFY_ASSERT(a_addr_range, req_i |-> 32'(addr_i) < DEPTH)

endmodule
