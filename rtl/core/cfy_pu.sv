// ============================================================================
// cfy_pu.sv : one processing unit, f or g element
// ============================================================================

module cfy_pu
  import cfy_pkg::*;
(
    input  logic func_i,
    input  msg_t a_i,
    input  msg_t b_i,
    input  logic beta_i,
    output msg_t y_o
);

  localparam int unsigned SUM_W = MSG_W + 1;

  logic        [MSG_W-2:0] mag_a;
  logic        [MSG_W-2:0] mag_b;
  logic        [MSG_W-2:0] mag_min;
  logic                    sign_f;
  msg_t                    f_val;
  logic signed [SUM_W-1:0] sum;
  msg_t                    g_val;

  // f: sign product times the smaller magnitude
  assign mag_a = a_i[MSG_W-1] ? (MSG_W - 1)'(-a_i) : a_i[MSG_W-2:0];
  assign mag_b = b_i[MSG_W-1] ? (MSG_W - 1)'(-b_i) : b_i[MSG_W-2:0];
  assign mag_min = (mag_a < mag_b) ? mag_a : mag_b;
  assign sign_f = a_i[MSG_W-1] ^ b_i[MSG_W-1];
  assign f_val = sign_f ? -msg_t'({1'b0, mag_min}) : msg_t'({1'b0, mag_min});

  // g: b plus or minus a, saturated to the message range
  assign sum = beta_i ? (SUM_W'(b_i) - SUM_W'(a_i)) : (SUM_W'(b_i) + SUM_W'(a_i));

  always_comb begin
    if (sum > SUM_W'(MSG_MAX)) begin
      g_val = msg_t'(MSG_MAX);
    end else if (sum < -SUM_W'(MSG_MAX)) begin
      g_val = -msg_t'(MSG_MAX);
    end else begin
      g_val = msg_t'(sum);
    end
  end

  assign y_o = func_i ? g_val : f_val;

endmodule
