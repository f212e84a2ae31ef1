// ============================================================================
// cfy_cmp_swap.sv : compare-exchange of two pruning keys
// ============================================================================

module cfy_cmp_swap #(
    parameter int unsigned KEY_W = 21
) (
    input  logic [KEY_W-1:0] a_i,
    input  logic [KEY_W-1:0] b_i,
    output logic [KEY_W-1:0] low_o,
    output logic [KEY_W-1:0] high_o
);

  logic swap;

  // equal keys stay in place
  assign swap   = b_i < a_i;
  assign low_o  = swap ? b_i : a_i;
  assign high_o = swap ? a_i : b_i;

endmodule
