// ============================================================================
// cfy_skid.sv : two-entry skid buffer
// ============================================================================

`include "cfy_assert.svh"

module cfy_skid #(
    parameter int unsigned WIDTH = 8,
    parameter type T = logic [WIDTH-1:0]
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  logic out_valid_q, skid_valid_q;
  T out_data_q, skid_data_q;
  logic in_take, out_load;

  assign in_ready_o = !skid_valid_q;
  assign in_take = in_valid_i && in_ready_o;
  assign out_load = !out_valid_q || out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_load) begin
      // Skid entry first, as it is older
      out_valid_q  <= skid_valid_q || in_valid_i;
      skid_valid_q <= 1'b0;
    end else if (in_take) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      if (skid_valid_q) out_data_q <= skid_data_q;
      else if (in_valid_i) out_data_q <= in_data_i;
    end
    if (!out_load && in_take) skid_data_q <= in_data_i;
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  // Assertions
  `CFY_ASSERT_STABLE_HS(a_out_hs, out_valid_o, out_ready_i, out_data_o)
  `CFY_ASSERT_NEVER(a_skid_only, skid_valid_q && !out_valid_q)
  `CFY_ASSERT_KNOWN(a_ctrl_known, {in_ready_o, out_valid_o})
  `CFY_COVER(c_skid_used, skid_valid_q && out_ready_i)

endmodule
