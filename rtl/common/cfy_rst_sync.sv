// ============================================================================
// cfy_rst_sync.sv : reset synchronizer
// ============================================================================

`include "cfy_assert.svh"

module cfy_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `CFY_ELAB_ASSERT(g_stages_chk, STAGES >= 2, "cfy_rst_sync: STAGES must be >= 2")

  // ASAP7 has no synchronizer cell, so the stages are plain flops. Keep them
  // together in placement with no logic between them.
  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sync_q <= '0;
    else sync_q <= {sync_q[STAGES-2:0], 1'b1};
  end

  assign rst_no = sync_q[STAGES-1];

  `CFY_ASSERT_KNOWN(a_rst_known, rst_no)

endmodule
