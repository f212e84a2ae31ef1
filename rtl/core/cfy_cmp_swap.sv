// ============================================================================
// cfy_cmp_swap.sv : compare-exchange of two pruning keys
// ============================================================================

module cfy_cmp_swap #(
    parameter int unsigned KEY_W = 21,
    // inputs come straight from the previous layer, unresolved
    parameter bit          SPEC  = 1'b0
) (
    input  logic [KEY_W-1:0] e_keep_i,
    input  logic [KEY_W-1:0] e_alt_i,
    input  logic             e_swap_i,
    input  logic [KEY_W-1:0] f_keep_i,
    input  logic [KEY_W-1:0] f_alt_i,
    input  logic             f_swap_i,
    output logic [KEY_W-1:0] e_o,
    output logic [KEY_W-1:0] f_o,
    output logic             swap_o
);

  assign e_o = e_swap_i ? e_alt_i : e_keep_i;
  assign f_o = f_swap_i ? f_alt_i : f_keep_i;

  // Equal keys stay in place. The speculative form compares all four
  // pairings while the previous layer's flags settle, so a layer adds one
  // select to the compare path instead of a whole comparator.
  if (SPEC) begin : g_spec
    logic [3:0] less;

    assign less[0] = f_keep_i < e_keep_i;
    assign less[1] = f_alt_i < e_keep_i;
    assign less[2] = f_keep_i < e_alt_i;
    assign less[3] = f_alt_i < e_alt_i;
    assign swap_o  = less[{e_swap_i, f_swap_i}];
  end else begin : g_plain
    logic unused_alt;

    assign unused_alt = ^{e_alt_i, e_swap_i, f_alt_i, f_swap_i};
    assign swap_o     = f_o < e_o;
  end

endmodule
