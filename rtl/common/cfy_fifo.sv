// ============================================================================
// cfy_fifo.sv : synchronous FIFO with flop storage
// ============================================================================

`include "cfy_assert.svh"

module cfy_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,  // power of two, >= 2
    parameter type T = logic [WIDTH-1:0],
    parameter bit CHECK_PUSH_HS = 1'b1,
    localparam int unsigned AW = $clog2(DEPTH),
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic push_valid_i,
    output logic push_ready_o,
    input  T     push_data_i,

    output logic pop_valid_o,
    input  logic pop_ready_i,
    output T     pop_data_o,

    output logic [CW-1:0] count_o
);

  `CFY_ELAB_ASSERT(g_depth_chk, DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0,
                   "cfy_fifo: DEPTH must be a power of two >= 2")

  // Pointers with a wrap bit
  logic [AW:0] wr_ptr_q, rd_ptr_q;
  logic push, pop, full, empty;
  T mem_q[DEPTH];

  assign full = (wr_ptr_q[AW] != rd_ptr_q[AW]) && (wr_ptr_q[AW-1:0] == rd_ptr_q[AW-1:0]);
  assign empty = (wr_ptr_q == rd_ptr_q);

  // Ready and valid come from the pointers alone, so a full FIFO refuses a
  // push in the cycle of a pop.
  assign push_ready_o = !full;
  assign pop_valid_o = !empty;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= rd_ptr_q + 1'b1;
    end
  end

  // Storage, not reset
  always_ff @(posedge clk_i) begin
    if (push) mem_q[wr_ptr_q[AW-1:0]] <= push_data_i;
  end

  assign pop_data_o = mem_q[rd_ptr_q[AW-1:0]];

  assign count_o = wr_ptr_q - rd_ptr_q;

  // Assertions
  `CFY_ASSERT_NEVER(a_push_full, push && full)
  `CFY_ASSERT_NEVER(a_pop_empty, pop && empty)
  `CFY_ASSERT(a_count_range, count_o <= CW'(DEPTH))
  `CFY_ASSERT(a_count_step, ##1 count_o == $past(count_o) + CW'($past(push)) - CW'($past(pop)))
  `CFY_ASSERT_KNOWN(a_ctrl_known, {push_ready_o, pop_valid_o, count_o})
  `CFY_ASSERT_STABLE_HS(a_pop_hs, pop_valid_o, pop_ready_i, pop_data_o)
  if (CHECK_PUSH_HS) begin : g_push_hs
    `CFY_ASSERT_STABLE_HS(a_push_hs, push_valid_i, push_ready_o, push_data_i)
  end
  `CFY_COVER(c_full, full)
  `CFY_COVER(c_full_pop, full && pop)
  `CFY_COVER(c_push_pop, push && pop)

endmodule
