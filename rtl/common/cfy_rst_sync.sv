// Active-low reset synchronizer: rst_no asserts asynchronously with rst_ni and
// deasserts synchronously, STAGES clk_i edges after rst_ni rises.
// ASAP7 has no dedicated synchronizer cell, so the stages are plain flops;
// keep them together in placement (no logic between them).

`include "cfy_assert.svh"

module cfy_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,  // asynchronous
    output logic rst_no   // async assert, sync deassert
);

  `CFY_ELAB_ASSERT(g_stages_chk, STAGES >= 2, "cfy_rst_sync: STAGES must be >= 2")

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sync_q <= '0;
    else sync_q <= {sync_q[STAGES-2:0], 1'b1};
  end

  assign rst_no = sync_q[STAGES-1];

  `CFY_ASSERT_KNOWN(a_rst_known, rst_no)

endmodule
