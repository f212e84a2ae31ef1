// ============================================================================
// cfy_llrin_bank.sv : one LLR accumulator bank of 16 lanes
// ============================================================================

`include "cfy_assert.svh"

module cfy_llrin_bank
  import cfy_pkg::*;
#(
    localparam int unsigned BANK_LANES = LLR_PER_BEAT,
    localparam int unsigned ROWS       = NMAX / BANK_LANES,
    localparam int unsigned ROW_W      = $clog2(ROWS),
    localparam int unsigned READ_PORTS = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Empty every written flag in one cycle
    input logic clear_i,
    // Accumulators start at the stored combining values
    input logic loaded_i,

    input logic [BANK_LANES-1:0]            acc_valid_i,
    input logic [BANK_LANES-1:0][ROW_W-1:0] acc_row_i,
    input llr_t [BANK_LANES-1:0]            acc_llr_i,

    input logic [BANK_LANES-1:0] load_valid_i,
    input logic [     ROW_W-1:0] load_row_i,
    input acc_t [BANK_LANES-1:0] load_acc_i,

    input  logic [READ_PORTS-1:0][     ROW_W-1:0] rd_row_i,
    output acc_t [READ_PORTS-1:0][BANK_LANES-1:0] rd_acc_o,
    output logic [READ_PORTS-1:0][BANK_LANES-1:0] rd_written_o
);

  localparam int unsigned LANE_READS = READ_PORTS + 1;

  // ==========================================================================
  // Written flags
  // ==========================================================================

  logic [ROWS-1:0][BANK_LANES-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (clear_i) begin
      written_q <= '0;
    end else begin
      for (int lane = 0; lane < BANK_LANES; lane++) begin
        if (acc_valid_i[lane]) written_q[acc_row_i[lane]][lane] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================

  for (genvar lane = 0; lane < BANK_LANES; lane++) begin : g_lane
    logic        [LANE_READS-1:0][ROW_W-1:0] raddr;
    acc_t        [LANE_READS-1:0]            rdata;
    logic                                    we;
    logic        [     ROW_W-1:0]            waddr;
    acc_t                                    wdata;
    acc_t                                    old_acc;
    logic signed [       ACC_W:0]            sum;

    assign raddr[0] = acc_row_i[lane];
    for (genvar port = 0; port < READ_PORTS; port++) begin : g_port
      assign raddr[port+1]            = rd_row_i[port];
      assign rd_acc_o[port][lane]     = rdata[port+1];
      assign rd_written_o[port][lane] = written_q[rd_row_i[port]][lane];
    end

    // Read-modify-write in one cycle, so back-to-back updates of a position
    // need no forwarding.
    assign old_acc = (written_q[acc_row_i[lane]][lane] || loaded_i) ? rdata[0] : '0;
    assign sum     = (ACC_W + 1)'(old_acc) + (ACC_W + 1)'(acc_llr_i[lane]);

    always_comb begin
      we    = acc_valid_i[lane] || load_valid_i[lane];
      waddr = acc_valid_i[lane] ? acc_row_i[lane] : load_row_i;
      if (!acc_valid_i[lane]) begin
        wdata = load_acc_i[lane];
      end else if (sum > (ACC_W + 1)'(ACC_MAX)) begin
        wdata = acc_t'(ACC_MAX);
      end else if (sum < -(ACC_W + 1)'(ACC_MAX)) begin
        wdata = acc_t'(-ACC_MAX);
      end else begin
        wdata = acc_t'(sum);
      end
    end

    cfy_lane_ram #(
        .WIDTH   (ACC_W),
        .DEPTH   (ROWS),
        .NREAD   (LANE_READS),
        .REG_READ(1'b0)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .re_i   ({LANE_READS{1'b1}}),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );

    `CFY_ASSERT_NEVER(a_write_collision, acc_valid_i[lane] && load_valid_i[lane])
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ASSERT_NEVER(a_clear_while_writing, clear_i && (|acc_valid_i || |load_valid_i))
  `CFY_ASSERT_KNOWN(a_ctrl_known, {clear_i, acc_valid_i, load_valid_i})

endmodule
