// ============================================================================
// cfy_pu.sv : processing unit, f, g or four cost sums
// ============================================================================

`include "cfy_assert.svh"

module cfy_pu
  import cfy_pkg::*;
#(
    parameter bit MAG_EN = 1'b1
) (
    input  pu_mode_e                 mode_i,
    input  msg_t                     a_i,
    input  msg_t                     b_i,
    input  logic                     beta_i,
    input  logic                     diff_i,
    input  cost_t    [PU_ADDERS-1:0] comb_a_i,
    input  cost_t    [PU_ADDERS-1:0] comb_b_i,
    output msg_t                     y_o,
    output logic     [    MSG_W-2:0] mag_o,
    output msg_t                     diff_o,
    output cost_t    [PU_ADDERS-1:0] comb_o
);

  localparam int unsigned SUM_W = MSG_W + 1;
  localparam int unsigned ADD_W = (SUM_W > COST_W) ? SUM_W : COST_W;
  localparam int unsigned MAG_W = MSG_W - 1;

  // Adder roles in f and g
  localparam int unsigned ADD_NEG_A = 0;
  localparam int unsigned ADD_NEG_B = 1;
  localparam int unsigned ADD_CMP = 2;
  localparam int unsigned ADD_SUM = 3;

  typedef logic signed [ADD_W-1:0] word_t;

  logic  comb;
  logic  same_sign;
  word_t a_w;
  word_t b_w;
  logic  sign_a;
  logic  sign_b;

  assign comb   = (mode_i == PU_COMB);
  assign a_w    = ADD_W'(a_i);
  assign b_w    = ADD_W'(b_i);
  assign sign_a = a_i[MSG_W-1];
  assign sign_b    = b_i[MSG_W-1];
  assign same_sign = (sign_a == sign_b);

  // ==========================================================================
  // Adders
  // ==========================================================================

  word_t neg_a_x;
  word_t neg_a_y;
  word_t neg_b_x;
  word_t neg_b_y;
  word_t neg_a;
  word_t neg_b;
  logic [MAG_W-1:0] mag_a;
  logic [MAG_W-1:0] mag_b;
  word_t cmp_x;
  word_t cmp_y;
  logic [1:0] cmp_c;
  word_t sum_x;
  word_t sum_y;
  logic sum_c;
  word_t cmp;
  word_t sum;

  // Magnitudes, or cost sums 0 and 1. A g leaves the second magnitude adder
  // free, and the look-ahead uses it for b - a.
  logic diff_g;

  assign diff_g  = diff_i && (mode_i == PU_G);
  assign neg_a_x = comb ? word_t'(comb_a_i[ADD_NEG_A]) : ~a_w;
  assign neg_a_y = comb ? word_t'(comb_b_i[ADD_NEG_A]) : '0;
  assign neg_a   = neg_a_x + neg_a_y + word_t'(!comb);
  always_comb begin
    if (mode_i == PU_F) begin
      neg_b_x = ~b_w;
      neg_b_y = '0;
    end else if (diff_g) begin
      neg_b_x = b_w;
      neg_b_y = ~a_w;
    end else begin
      neg_b_x = word_t'(comb_a_i[ADD_NEG_B]);
      neg_b_y = word_t'(comb_b_i[ADD_NEG_B]);
    end
  end
  assign neg_b = neg_b_x + neg_b_y + word_t'((mode_i == PU_F) || diff_g);
  assign mag_a = sign_a ? MAG_W'(neg_a) : MAG_W'(a_w);
  assign mag_b = sign_b ? MAG_W'(neg_b) : MAG_W'(b_w);

  // Comparison in f, the negated sum in g, or cost sum 2. The comparison
  // works on a and b directly, a - b for equal signs and a + b otherwise, and
  // the negated sum -(b + a) is taken as ~a + ~b + 2, so that no adder output
  // feeds another adder's input in f or g. The negated sum is needed for a
  // leaf magnitude only, and lanes that never hold a leaf message leave the
  // adder free in g.
  always_comb begin
    case (mode_i)
      PU_F: begin
        cmp_x = a_w;
        cmp_y = same_sign ? ~b_w : b_w;
        cmp_c = {1'b0, same_sign};
      end
      PU_G: begin
        if (MAG_EN) begin
          cmp_x = beta_i ? a_w : ~a_w;
          cmp_y = ~b_w;
          cmp_c = beta_i ? 2'd1 : 2'd2;
        end else begin
          cmp_x = word_t'(comb_a_i[ADD_CMP]);
          cmp_y = word_t'(comb_b_i[ADD_CMP]);
          cmp_c = '0;
        end
      end
      default: begin
        cmp_x = word_t'(comb_a_i[ADD_CMP]);
        cmp_y = word_t'(comb_b_i[ADD_CMP]);
        cmp_c = '0;
      end
    endcase
  end

  // Sum in g, or cost sum 3. An f leaves this adder free.
  always_comb begin
    if (mode_i == PU_G) begin
      sum_x = b_w;
      sum_y = beta_i ? ~a_w : a_w;
      sum_c = beta_i;
    end else begin
      sum_x = word_t'(comb_a_i[ADD_SUM]);
      sum_y = word_t'(comb_b_i[ADD_SUM]);
      sum_c = 1'b0;
    end
  end

  assign cmp = cmp_x + cmp_y + word_t'(cmp_c);
  assign sum = sum_x + sum_y + word_t'(sum_c);

  assign comb_o[ADD_NEG_A] = cost_t'(neg_a);
  assign comb_o[ADD_NEG_B] = cost_t'(neg_b);
  assign comb_o[ADD_CMP] = cost_t'(cmp);
  assign comb_o[ADD_SUM] = cost_t'(sum);

  // ==========================================================================
  // Message and magnitude
  // ==========================================================================

  // f takes the operand of smaller magnitude times the other sign. g is
  // saturated, and its magnitude comes from the negated sum.
  logic cmp_negative;
  logic a_smaller;

  // Equal magnitudes give the same f either way, so the operand is picked by
  // the sign of the compare alone, without its zero test
  assign cmp_negative = cmp[ADD_W-1];
  assign a_smaller    = sign_a ^ cmp_negative;

  always_comb begin
    if (mode_i == PU_G) begin
      if (sum > word_t'(MSG_MAX)) begin
        y_o = msg_t'(MSG_MAX);
      end else if (sum < -word_t'(MSG_MAX)) begin
        y_o = -msg_t'(MSG_MAX);
      end else begin
        y_o = msg_t'(sum);
      end
      if (sum[ADD_W-1]) begin
        mag_o = (cmp > word_t'(MSG_MAX)) ? MAG_W'(MSG_MAX) : MAG_W'(cmp);
      end else begin
        mag_o = (sum > word_t'(MSG_MAX)) ? MAG_W'(MSG_MAX) : MAG_W'(sum);
      end
    end else begin
      if (a_smaller) begin
        y_o = msg_t'(sign_b ? neg_a : a_w);
      end else begin
        y_o = msg_t'(sign_a ? neg_b : b_w);
      end
      mag_o = a_smaller ? mag_a : mag_b;
    end
  end

  // Second g value of the look-ahead, saturated like the first
  always_comb begin
    if (neg_b > word_t'(MSG_MAX)) begin
      diff_o = msg_t'(MSG_MAX);
    end else if (neg_b < -word_t'(MSG_MAX)) begin
      diff_o = -msg_t'(MSG_MAX);
    end else begin
      diff_o = msg_t'(neg_b);
    end
  end

  `CFY_ELAB_ASSERT(g_width_chk, ADD_W >= COST_W && MMAX * MSG_MAX < (1 << COST_W),
                   "cfy_pu: a cost sum must fit the adders")

endmodule
