// ============================================================================
// cfy_mpu.sv : processing units and symbol cost combination
// ============================================================================

`include "cfy_assert.svh"

module cfy_mpu
  import cfy_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input core_cfg_t cfg_i,

    // op issue from cfy_seq
    input logic            op_valid_i,
    input logic            op_func_i,
    input logic            op_leaf_i,
    input sym_info_t       op_info_i,
    input logic            op_group_en_i,
    input logic      [1:0] op_group_i,

    // operands from cfy_lmem, one cycle after issue
    input msg_t [LANES-1:0] opnd_a_i,
    input msg_t [LANES-1:0] opnd_b_i,
    input logic [LANES-1:0] opnd_beta_i,

    // output register, also the bypass and the write data
    output msg_t [LANES-1:0] pu_out_o,

    // symbol costs
    output logic                              cost_valid_o,
    output cost_t     [LMAX-1:0][HYP_MAX-1:0] cost_o,
    output sym_info_t                         cost_info_o
);

  localparam int unsigned PAIR_HYP = 4;
  localparam int unsigned MAG_W = MSG_W - 1;

  // ==========================================================================
  // Execute stage control
  // ==========================================================================

  logic            exec_valid_q;
  logic            exec_func_q;
  logic            exec_leaf_q;
  sym_info_t       exec_info_q;
  logic            exec_group_en_q;
  logic      [1:0] exec_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exec_valid_q    <= 1'b0;
      exec_func_q     <= 1'b0;
      exec_leaf_q     <= 1'b0;
      exec_info_q     <= '0;
      exec_group_en_q <= 1'b0;
      exec_group_q    <= '0;
    end else begin
      exec_valid_q    <= op_valid_i;
      exec_func_q     <= op_func_i;
      exec_leaf_q     <= op_leaf_i;
      exec_info_q     <= op_info_i;
      exec_group_en_q <= op_group_en_i;
      exec_group_q    <= op_group_i;
    end
  end

  // ==========================================================================
  // Processing units
  // ==========================================================================

  logic [      2:0] lane_shift;
  logic [      6:0] lane_mask;
  msg_t [LANES-1:0] pu_y;
  logic [LANES-1:0] lane_en;
  msg_t [LANES-1:0] out_q;

  assign lane_shift = 3'd7 - 3'(cfg_i.l_log2);
  assign lane_mask  = 7'((8'd1 << lane_shift) - 8'd1);

  for (genvar j = 0; j < LANES; j++) begin : g_pu
    logic [6:0] slot_lane;
    logic [1:0] lane_group;

    cfy_pu u_pu (
        .func_i(exec_func_q),
        .a_i   (opnd_a_i[j]),
        .b_i   (opnd_b_i[j]),
        .beta_i(opnd_beta_i[j]),
        .y_o   (pu_y[j])
    );

    // Sub-chunk lane groups of 32 when a level-1 op is narrower than a slot
    assign slot_lane  = 7'(j) & lane_mask;
    assign lane_group = 2'(slot_lane >> 5);
    assign lane_en[j] = exec_valid_q && (!exec_group_en_q || (lane_group == exec_group_q));

    always_ff @(posedge clk_i) begin
      if (lane_en[j]) begin
        out_q[j] <= pu_y[j];
      end
    end
  end

  assign pu_out_o = out_q;

  // ==========================================================================
  // Leaf messages and bit costs
  // ==========================================================================

  // The first combination stage runs in the leaf op's own cycle, on the PU
  // results before the output register
  logic [LMAX-1:0][MMAX-1:0][1:0][MAG_W-1:0] bit_cost;

  for (genvar s = 0; s < LMAX; s++) begin : g_leaf
    for (genvar k = 0; k < MMAX; k++) begin : g_msg
      msg_t             lambda;
      logic [MAG_W-1:0] mag;

      always_comb begin
        case (cfg_i.l_log2)
          2'd0:    lambda = pu_y[(s % 1) * 128 + k];
          2'd1:    lambda = pu_y[(s % 2) * 64 + k];
          2'd2:    lambda = pu_y[(s % 4) * 32 + k];
          default: lambda = pu_y[s * 16 + k];
        endcase
      end

      assign mag = lambda[MSG_W-1] ? MAG_W'(-lambda) : lambda[MAG_W-1:0];
      assign bit_cost[s][k][0] = lambda[MSG_W-1] ? mag : '0;
      assign bit_cost[s][k][1] = lambda[MSG_W-1] ? '0 : mag;
    end
  end

  // ==========================================================================
  // Symbol combination
  // ==========================================================================

  // Stage one: pair costs over messages 0-1 and 2-3 (the M = 2 result), or
  // the bit costs of message 0 at M = 1
  cost_t     [LMAX-1:0][PAIR_HYP-1:0] pair_lo_d;
  cost_t     [LMAX-1:0][PAIR_HYP-1:0] pair_hi_d;
  cost_t     [LMAX-1:0][PAIR_HYP-1:0] pair_lo_q;
  cost_t     [LMAX-1:0][PAIR_HYP-1:0] pair_hi_q;
  logic                               pair_valid_q;
  sym_info_t                          pair_info_q;

  // Stage two: all sixteen hypotheses (the M = 4 result)
  cost_t     [LMAX-1:0][ HYP_MAX-1:0] quad_d;

  for (genvar s = 0; s < LMAX; s++) begin : g_comb
    for (genvar v = 0; v < PAIR_HYP; v++) begin : g_pair
      always_comb begin
        if (cfg_i.m_log2 == 2'd0) begin
          pair_lo_d[s][v] = (v < 2) ? COST_W'(bit_cost[s][0][v%2]) : '0;
        end else begin
          pair_lo_d[s][v] = COST_W'(bit_cost[s][0][v%2^v/2]) + COST_W'(bit_cost[s][1][v/2]);
        end
      end
      assign pair_hi_d[s][v] = COST_W'(bit_cost[s][2][v%2^v/2]) + COST_W'(bit_cost[s][3][v/2]);
    end
    for (genvar h = 0; h < HYP_MAX; h++) begin : g_quad
      assign quad_d[s][h] = pair_lo_q[s][(h%4)^(h/4)] + pair_hi_q[s][h/4];
    end
  end

  always_ff @(posedge clk_i) begin
    if (exec_valid_q && exec_leaf_q) begin
      pair_lo_q <= pair_lo_d;
      pair_hi_q <= pair_hi_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
      pair_info_q  <= '0;
    end else begin
      pair_valid_q <= exec_valid_q && exec_leaf_q;
      pair_info_q  <= exec_info_q;
    end
  end

  // ==========================================================================
  // Cost output
  // ==========================================================================

  // Costs leave one cycle after the leaf op. The M = 4 stage-two adders are
  // not registered here because cfy_mask registers the costs after its slot
  // select, and one 9-bit add with that select fits the cycle.
  always_comb begin
    cost_o       = '0;
    cost_valid_o = pair_valid_q;
    cost_info_o  = pair_info_q;
    if (cfg_i.m_log2 == 2'd2) begin
      cost_o = quad_d;
    end else begin
      for (int s = 0; s < LMAX; s++) begin
        for (int h = 0; h < PAIR_HYP; h++) begin
          cost_o[s][h] = pair_lo_q[s][h];
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ASSERT_KNOWN(a_cost_valid_known, cost_valid_o)
  `CFY_ASSERT(a_m_range, cost_valid_o |-> cfg_i.m_log2 <= 2'd2)
  `CFY_ASSERT(a_group_range, op_valid_i && op_group_en_i |-> cfg_i.l_log2 <= 2'd1)
  `CFY_ASSERT(a_cost_range, cost_valid_o |-> cost_o[0][0] <= COST_W'(4 * MSG_MAX))
  `CFY_ASSERT_NEVER(a_leaf_group, op_valid_i && op_leaf_i && op_group_en_i)

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.n_log2, cfg_i.q, cfg_i.k, cfg_i.crc_len, cfg_i.crc_poly,
                        cfg_i.crc_init, cfg_i.id, cfg_i.et_threshold, cfg_i.table_half,
                        cfg_i.tag, cfg_i.index, cfg_i.comb_updated};

endmodule
