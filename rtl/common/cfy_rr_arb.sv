// ============================================================================
// cfy_rr_arb.sv : round-robin arbiter
// ============================================================================

`include "cfy_assert.svh"

module cfy_rr_arb #(
    parameter  int unsigned N  = 4,
    localparam int unsigned IW = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [ N-1:0] req_i,
    input  logic          accept_i,
    output logic [ N-1:0] gnt_o,
    output logic [IW-1:0] gnt_idx_o
);

  `CFY_ELAB_ASSERT(g_n_chk, N >= 1, "cfy_rr_arb: N must be >= 1")

  // Requesters at or after the priority pointer
  logic [N-1:0] mask_q, mask_d, req_masked, gnt_masked, gnt_unmasked;

  assign req_masked = req_i & mask_q;
  // Lowest set bit
  assign gnt_masked = req_masked & (~req_masked + 1'b1);
  assign gnt_unmasked = req_i & (~req_i + 1'b1);
  assign gnt_o = (|req_masked) ? gnt_masked : gnt_unmasked;

  // Next priority mask
  for (genvar i = 0; i < N; i++) begin : g_mask
    if (i == 0) begin : g_lsb
      assign mask_d[i] = 1'b0;
    end else begin : g_bit
      assign mask_d[i] = |gnt_o[i-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mask_q <= '1;
    else if (accept_i && |gnt_o) mask_q <= mask_d;
  end

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) gnt_idx_o = IW'(i);
    end
  end

  // Assertions
  `CFY_ASSERT(a_gnt_onehot, $onehot0(gnt_o))
  `CFY_ASSERT_NEVER(a_gnt_no_req, |(gnt_o & ~req_i))
  `CFY_ASSERT(a_gnt_if_req, |req_i |-> |gnt_o)
  `CFY_ASSERT(a_accept_gnt, accept_i |-> |gnt_o)
  `CFY_ASSERT_KNOWN(a_gnt_known, gnt_o)
  `CFY_COVER(c_all_req, &req_i)

endmodule
