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
    output logic [READ_PORTS-1:0][BANK_LANES-1:0] rd_written_o,

    // Updates still in the pipeline
    output logic busy_o
);

  localparam int unsigned LANE_READS = READ_PORTS + 1;

  // ==========================================================================
  // Written flags
  // ==========================================================================

  logic [      ROWS-1:0][BANK_LANES-1:0] written_q;
  logic [BANK_LANES-1:0]                 add_valid_q;
  logic [BANK_LANES-1:0][     ROW_W-1:0] add_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (clear_i) begin
      written_q <= '0;
    end else begin
      for (int lane = 0; lane < BANK_LANES; lane++) begin
        if (add_valid_q[lane]) written_q[add_row_q[lane]][lane] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================

  // The read-modify-write takes two cycles: the row is read in the first and
  // the sum is written in the second. An update that reads the row being
  // written in the same cycle takes the sum from the forwarding register.
  for (genvar lane = 0; lane < BANK_LANES; lane++) begin : g_lane
    logic        [LANE_READS-1:0][ROW_W-1:0] raddr;
    acc_t        [LANE_READS-1:0]            rdata;
    acc_t                                    stored;
    logic                                    forward;
    llr_t                                    add_llr_q;
    acc_t                                    add_old_q;
    logic                                    add_forward_q;
    acc_t                                    last_sum_q;
    acc_t                                    old_acc;
    logic signed [       ACC_W:0]            sum;
    acc_t                                    sum_sat;
    logic                                    we;
    logic        [     ROW_W-1:0]            waddr;
    acc_t                                    wdata;

    assign raddr[0] = acc_row_i[lane];
    for (genvar port = 0; port < READ_PORTS; port++) begin : g_port
      assign raddr[port+1]            = rd_row_i[port];
      assign rd_acc_o[port][lane]     = rdata[port+1];
      assign rd_written_o[port][lane] = written_q[rd_row_i[port]][lane];
    end

    // Read stage
    assign stored  = (written_q[acc_row_i[lane]][lane] || loaded_i) ? rdata[0] : '0;
    assign forward = add_valid_q[lane] && (add_row_q[lane] == acc_row_i[lane]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) add_valid_q[lane] <= 1'b0;
      else add_valid_q[lane] <= acc_valid_i[lane];
    end

    always_ff @(posedge clk_i) begin
      if (acc_valid_i[lane]) begin
        add_row_q[lane] <= acc_row_i[lane];
        add_llr_q       <= acc_llr_i[lane];
        add_old_q       <= stored;
        add_forward_q   <= forward;
      end
      if (add_valid_q[lane]) last_sum_q <= sum_sat;
    end

    // Add stage
    assign old_acc = add_forward_q ? last_sum_q : add_old_q;
    assign sum     = (ACC_W + 1)'(old_acc) + (ACC_W + 1)'(add_llr_q);

    always_comb begin
      if (sum > (ACC_W + 1)'(ACC_MAX)) sum_sat = acc_t'(ACC_MAX);
      else if (sum < -(ACC_W + 1)'(ACC_MAX)) sum_sat = acc_t'(-ACC_MAX);
      else sum_sat = acc_t'(sum);
    end

    assign we    = add_valid_q[lane] || load_valid_i[lane];
    assign waddr = add_valid_q[lane] ? add_row_q[lane] : load_row_i;
    assign wdata = add_valid_q[lane] ? sum_sat : load_acc_i[lane];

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

    `CFY_ASSERT_NEVER(a_write_collision, add_valid_q[lane] && load_valid_i[lane])
    `CFY_ASSERT_NEVER(a_load_during_read, acc_valid_i[lane] && load_valid_i[lane])
  end

  assign busy_o = |add_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ASSERT_NEVER(a_clear_while_writing,
                    clear_i && (|acc_valid_i || |add_valid_q || |load_valid_i))
  `CFY_ASSERT_KNOWN(a_ctrl_known, {clear_i, acc_valid_i, load_valid_i})

endmodule
