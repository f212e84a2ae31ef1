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
    input logic                       op_valid_i,
    input logic                       op_func_i,
    input logic                       op_leaf_i,
    input sym_info_t                  op_info_i,
    input logic                       op_group_en_i,
    input logic      [L1_GROUP_W-1:0] op_group_i,

    // operands from cfy_lmem, two cycles after issue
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

  localparam int unsigned BIT_HYP = 2;
  localparam int unsigned PAIR_HYP = BIT_HYP * BIT_HYP;
  localparam int unsigned MAG_W = MSG_W - 1;

  // ==========================================================================
  // Stage control
  // ==========================================================================

  typedef struct packed {
    logic                  func;
    logic                  leaf;
    sym_info_t             info;
    logic                  group_en;
    logic [L1_GROUP_W-1:0] group;
  } stage_ctl_t;

  // Operands are registered in cfy_lmem one cycle after issue, and the PUs
  // compute in the cycle after that
  logic       opnd_valid_q;
  logic       pu_valid_q;
  stage_ctl_t opnd_ctl_q;
  stage_ctl_t pu_ctl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opnd_valid_q <= 1'b0;
      pu_valid_q   <= 1'b0;
    end else begin
      opnd_valid_q <= op_valid_i;
      pu_valid_q   <= opnd_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    opnd_ctl_q <= '{
        func: op_func_i,
        leaf: op_leaf_i,
        info: op_info_i,
        group_en: op_group_en_i,
        group: op_group_i
    };
    pu_ctl_q <= opnd_ctl_q;
  end

  // ==========================================================================
  // Processing units
  // ==========================================================================

  logic [LANE_LOG2_W-1:0] lane_shift;
  logic [ LANE_IDX_W-1:0] lane_mask;
  msg_t [      LANES-1:0] pu_y;
  logic [      LANES-1:0] lane_en;
  msg_t [      LANES-1:0] out_q;

  assign lane_shift = LANE_LOG2_W'(LANE_IDX_W) - LANE_LOG2_W'(cfg_i.l_log2);
  assign lane_mask  = LANE_IDX_W'(((LANE_IDX_W + 1)'(1) << lane_shift) - (LANE_IDX_W + 1)'(1));

  for (genvar j = 0; j < LANES; j++) begin : g_pu
    localparam logic [LANE_IDX_W-1:0] LANE = LANE_IDX_W'(j);

    logic [LANE_IDX_W-1:0] slot_lane;
    logic [L1_GROUP_W-1:0] lane_group;

    cfy_pu u_pu (
        .func_i(pu_ctl_q.func),
        .a_i   (opnd_a_i[j]),
        .b_i   (opnd_b_i[j]),
        .beta_i(opnd_beta_i[j]),
        .y_o   (pu_y[j])
    );

    // Lane groups of the level-1 width when a level-1 op is narrower than a
    // slot
    assign slot_lane  = LANE & lane_mask;
    assign lane_group = L1_GROUP_W'(slot_lane >> L1_LANE_LOG2);
    assign lane_en[j] = pu_valid_q && (!pu_ctl_q.group_en || (lane_group == pu_ctl_q.group));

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
  logic [LMAX-1:0][MMAX-1:0][BIT_HYP-1:0][MAG_W-1:0] bit_cost;

  for (genvar s = 0; s < LMAX; s++) begin : g_leaf
    for (genvar k = 0; k < MMAX; k++) begin : g_msg
      msg_t             lambda;
      logic [MAG_W-1:0] mag;

      always_comb begin
        lambda = pu_y[s*MIN_SLOT_LANES+k];
        for (int l = 0; l < LOG2_LMAX; l++) begin
          if (cfg_i.l_log2 == L_LOG2_W'(l)) begin
            lambda = pu_y[(s%(1<<l))*(LANES>>l)+k];
          end
        end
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
        if (cfg_i.m_log2 == '0) begin
          pair_lo_d[s][v] = (v < BIT_HYP) ? COST_W'(bit_cost[s][0][v%BIT_HYP]) : '0;
        end else begin
          pair_lo_d[s][v] = COST_W'(bit_cost[s][0][(v%BIT_HYP)^(v/BIT_HYP)])
                          + COST_W'(bit_cost[s][1][v/BIT_HYP]);
        end
      end
      assign pair_hi_d[s][v] = COST_W'(bit_cost[s][2][(v%BIT_HYP)^(v/BIT_HYP)])
                             + COST_W'(bit_cost[s][3][v/BIT_HYP]);
    end
    for (genvar h = 0; h < HYP_MAX; h++) begin : g_quad
      assign quad_d[s][h] = pair_lo_q[s][(h%PAIR_HYP)^(h/PAIR_HYP)] + pair_hi_q[s][h/PAIR_HYP];
    end
  end

  always_ff @(posedge clk_i) begin
    if (pu_valid_q && pu_ctl_q.leaf) begin
      pair_lo_q   <= pair_lo_d;
      pair_hi_q   <= pair_hi_d;
      pair_info_q <= pu_ctl_q.info;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
    end else begin
      pair_valid_q <= pu_valid_q && pu_ctl_q.leaf;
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
    if (cfg_i.m_log2 == M_LOG2_W'(LOG2_MMAX)) begin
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
  `CFY_ASSERT(a_m_range, cost_valid_o |-> cfg_i.m_log2 <= M_LOG2_W'(LOG2_MMAX))
  `CFY_ASSERT(a_group_range,
              op_valid_i && op_group_en_i |-> lane_shift > LANE_LOG2_W'(L1_LANE_LOG2))
  `CFY_ASSERT(a_cost_range, cost_valid_o |-> cost_o[0][0] <= COST_W'(MMAX * MSG_MAX))
  `CFY_ASSERT_NEVER(a_leaf_group, op_valid_i && op_leaf_i && op_group_en_i)

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.n_log2, cfg_i.q, cfg_i.k, cfg_i.crc_len, cfg_i.crc_poly,
                        cfg_i.crc_init, cfg_i.id, cfg_i.et_threshold, cfg_i.table_half,
                        cfg_i.tag, cfg_i.index, cfg_i.comb_updated};

endmodule
