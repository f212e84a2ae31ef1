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
    input logic                       op_pass_i,
    input logic                       op_leaf_i,
    input sym_info_t                  op_info_i,
    input logic                       op_group_en_i,
    input logic      [L1_GROUP_W-1:0] op_group_i,
    input logic                       op_pre_i,

    // look-ahead select, entering the execute stage in the next cycle
    input logic                        sel_valid_i,
    input logic                        sel_leaf_i,
    input sym_info_t                   sel_info_i,
    input logic      [LANE_LOG2_W-1:0] sel_size_log2_i,

    // decision from cfy_path, one cycle after the survivors
    input logic                        apply_valid_i,
    input logic [LMAX-1:0][SLOT_W-1:0] apply_source_i,
    input logic [LMAX-1:0][ HYP_W-1:0] apply_hyp_i,
    input logic [LMAX-1:0]             apply_active_i,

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

  // Symbol combination lanes within each group of MIN_SLOT_LANES. Leaf
  // messages sit at the start of a slot and never reach these lanes.
  localparam int unsigned ZERO_LANE = MMAX + 2;
  localparam int unsigned QUAD_LANE = 2 * MMAX;
  localparam int unsigned QUAD_LANES = HYP_MAX / PU_ADDERS;

  // Free adder of an f or a g
  localparam int unsigned ADDER_W = $clog2(PU_ADDERS);
  localparam int unsigned F_FREE_ADDER = 3;
  localparam int unsigned G_FREE_ADDER = 1;

  // Saturated messages never reach -128, so the magnitude fits MAG_W bits
  function automatic logic [MAG_W-1:0] magnitude(input msg_t value);
    return value[MSG_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  // ==========================================================================
  // Stage control
  // ==========================================================================

  typedef struct packed {
    logic                  func;
    logic                  pass;
    logic                  leaf;
    logic                  pre;
    logic                  select;
    sym_info_t             info;
    logic                  group_en;
    logic [L1_GROUP_W-1:0] group;
  } stage_ctl_t;

  // Operands are registered in cfy_lmem one cycle after issue, and the PUs
  // compute in the cycle after that. A look-ahead select has no operands and
  // enters the execute stage directly.
  logic                         opnd_valid_q;
  logic                         pu_valid_q;
  stage_ctl_t                   opnd_ctl_q;
  stage_ctl_t                   pu_ctl_q;
  logic       [LANE_LOG2_W-1:0] sel_size_log2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opnd_valid_q <= 1'b0;
      pu_valid_q   <= 1'b0;
    end else begin
      opnd_valid_q <= op_valid_i;
      pu_valid_q   <= opnd_valid_q || sel_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    opnd_ctl_q <= '{
        func: op_func_i || op_pass_i,
        pass: op_pass_i,
        leaf: op_leaf_i,
        pre: op_pre_i,
        select: 1'b0,
        info: op_info_i,
        group_en: op_group_en_i,
        group: op_group_i
    };
    if (sel_valid_i) begin
      pu_ctl_q <= '{
          func: 1'b1,
          pass: 1'b0,
          leaf: sel_leaf_i,
          pre: 1'b0,
          select: 1'b1,
          info: sel_info_i,
          group_en: 1'b0,
          group: '0
      };
      sel_size_log2_q <= sel_size_log2_i;
    end else begin
      pu_ctl_q <= opnd_ctl_q;
    end
  end

  // ==========================================================================
  // Symbol combination control
  // ==========================================================================

  // Stage one runs on adders of its own in the leaf op's cycle, so that no
  // path runs from the leaf messages into a PU output register. At M = 4,
  // stage two runs in the next cycle on four lanes per path, which no op
  // uses because the next op waits for the decision. An all-frozen symbol
  // needs the all-zero cost only, and the next symbol's ops may already be
  // in the PUs, so that one sum goes to the adder that an f or a g leaves
  // free. At M = 1 a cost is a magnitude or zero, so no stage runs and the
  // costs come from a register of the leaf messages.
  logic                     leaf_done;
  logic                     stage_one;
  logic                     stage_two;
  logic                     stage_two_zero;
  logic                     stage_two_any;
  logic                     leaf_valid_q;
  sym_info_t                leaf_info_q;
  logic                     quad_mode_q;
  logic                     bit_mode_q;
  logic      [L_LOG2_W-1:0] list_log2_q;
  logic      [M_LOG2_W-1:0] symbol_log2_q;

  // The configuration is fixed from candidate start, and the first op comes
  // many cycles later, so a registered decode is safe. It keeps the port
  // out of the lane selects ahead of the shared adders.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quad_mode_q   <= 1'b0;
      bit_mode_q    <= 1'b0;
      list_log2_q   <= '0;
      symbol_log2_q <= '0;
    end else begin
      quad_mode_q   <= (cfg_i.m_log2 == M_LOG2_W'(LOG2_MMAX));
      bit_mode_q    <= (cfg_i.m_log2 == '0);
      list_log2_q   <= cfg_i.l_log2;
      symbol_log2_q <= cfg_i.m_log2;
    end
  end

  assign leaf_done      = pu_valid_q && pu_ctl_q.leaf && !pu_ctl_q.pre;
  assign stage_one      = leaf_done && !bit_mode_q;
  assign stage_two      = leaf_valid_q && quad_mode_q && !leaf_info_q.all_frozen;
  assign stage_two_zero = leaf_valid_q && quad_mode_q && leaf_info_q.all_frozen;
  assign stage_two_any  = stage_two || stage_two_zero;

  // ==========================================================================
  // Processing units
  // ==========================================================================

  logic     [LANE_LOG2_W-1:0]                           lane_shift;
  logic     [ LANE_IDX_W-1:0]                           lane_mask;
  pu_mode_e                                             op_mode;
  logic     [    ADDER_W-1:0]                           zero_adder;
  msg_t     [      LANES-1:0]                           pu_y;
  logic     [      LANES-1:0][    MAG_W-1:0]            pu_mag;
  msg_t     [      LANES-1:0]                           pu_diff;
  msg_t     [      LANES-1:0]                           select_y;
  msg_t     [      LANES-1:0]                           leaf_y;
  logic     [      LANES-1:0][    MAG_W-1:0]            leaf_mag;
  cost_t    [      LANES-1:0][PU_ADDERS-1:0]            pu_comb;
  logic     [      LANES-1:0]                           lane_en;
  msg_t     [      LANES-1:0]                           out_q;

  // Leaf messages and stage-one results per path
  logic     [       LMAX-1:0][     MMAX-1:0]            msg_hard;
  logic     [       LMAX-1:0][     MMAX-1:0][MAG_W-1:0] msg_mag;
  cost_t    [       LMAX-1:0][ PAIR_HYP-1:0]            pair_lo;
  cost_t    [       LMAX-1:0][ PAIR_HYP-1:0]            pair_hi;
  cost_t    [       LMAX-1:0][ PAIR_HYP-1:0]            pair_lo_q;
  cost_t    [       LMAX-1:0][ PAIR_HYP-1:0]            pair_hi_q;

  assign lane_shift = LANE_LOG2_W'(LANE_IDX_W) - LANE_LOG2_W'(list_log2_q);
  assign lane_mask  = LANE_IDX_W'(((LANE_IDX_W + 1)'(1) << lane_shift) - (LANE_IDX_W + 1)'(1));
  assign op_mode    = pu_ctl_q.func ? PU_G : PU_F;
  assign zero_adder = (op_mode == PU_G) ? ADDER_W'(G_FREE_ADDER) : ADDER_W'(F_FREE_ADDER);

  for (genvar j = 0; j < LANES; j++) begin : g_pu
    localparam logic [LANE_IDX_W-1:0] LANE = LANE_IDX_W'(j);
    localparam int unsigned PATH = j / MIN_SLOT_LANES;
    localparam int unsigned OFFSET = j % MIN_SLOT_LANES;
    localparam bit ZERO = (OFFSET == ZERO_LANE);
    localparam bit QUAD = (OFFSET >= QUAD_LANE) && (OFFSET < QUAD_LANE + QUAD_LANES);
    localparam int unsigned QUAD_INDEX = QUAD ? OFFSET - QUAD_LANE : 0;

    logic     [LANE_IDX_W-1:0] slot_lane;
    logic     [L1_GROUP_W-1:0] lane_group;
    pu_mode_e                  mode;
    cost_t    [ PU_ADDERS-1:0] comb_a;
    cost_t    [ PU_ADDERS-1:0] comb_b;

    // Lane mode and cost operands
    if (ZERO || QUAD) begin : g_comb
      always_comb begin
        mode   = op_mode;
        comb_a = '0;
        comb_b = '0;
        if (stage_two && QUAD) begin
          mode = PU_COMB;
          for (int r = 0; r < PU_ADDERS; r++) begin
            comb_a[r] = pair_lo_q[PATH][r^QUAD_INDEX];
            comb_b[r] = pair_hi_q[PATH][QUAD_INDEX];
          end
        end else if (stage_two_zero && ZERO) begin
          comb_a = {PU_ADDERS{pair_lo_q[PATH][0]}};
          comb_b = {PU_ADDERS{pair_hi_q[PATH][0]}};
        end
      end
    end else begin : g_plain
      assign mode   = op_mode;
      assign comb_a = '0;
      assign comb_b = '0;
    end

    // Only the first MMAX lanes of a group can hold a leaf message
    cfy_pu #(
        .MAG_EN(OFFSET < MMAX)
    ) u_pu (
        .mode_i  (mode),
        .a_i     (opnd_a_i[j]),
        .b_i     (pu_ctl_q.pass ? '0 : opnd_b_i[j]),
        .beta_i  (opnd_beta_i[j] && !pu_ctl_q.pre && !pu_ctl_q.pass),
        .diff_i  (pu_ctl_q.pre),
        .comb_a_i(comb_a),
        .comb_b_i(comb_b),
        .y_o     (pu_y[j]),
        .mag_o   (pu_mag[j]),
        .diff_o  (pu_diff[j]),
        .comb_o  (pu_comb[j])
    );

    // Lane groups of the level-1 width when a level-1 op is narrower than a
    // slot
    assign slot_lane = LANE & lane_mask;
    assign lane_group = L1_GROUP_W'(slot_lane >> L1_LANE_LOG2);
    assign lane_en[j] = pu_valid_q && !pu_ctl_q.pre &&
                        (!pu_ctl_q.group_en || (lane_group == pu_ctl_q.group));

    always_ff @(posedge clk_i) begin
      if (lane_en[j]) begin
        out_q[j] <= pu_ctl_q.select ? select_y[j] : pu_y[j];
      end
    end

  end

  assign pu_out_o = out_q;

  // ==========================================================================
  // g look-ahead
  // ==========================================================================

  // While pruning runs, the pre-decision op computes both g values of every
  // slot (b + a on the sum adder, b - a on the adder that a g leaves free)
  // and keeps them with the partial sums of its level.
  msg_t [LANES-1:0] ahead_sum_q;
  msg_t [LANES-1:0] ahead_diff_q;
  logic [LANES-1:0] ahead_beta_q;

  always_ff @(posedge clk_i) begin
    if (pu_valid_q && pu_ctl_q.pre) begin
      ahead_sum_q  <= pu_y;
      ahead_diff_q <= pu_diff;
      ahead_beta_q <= opnd_beta_i;
    end
  end

  // The decision is applied one cycle after the survivors, in the select
  // cycle. Every new slot takes its source slot's values, and each element
  // its new partial sum: the source's, cleared at the leaf level, plus the
  // decided symbol's x = v F^m repeated across the node.
  //
  // The decision ports are the late inputs, so everything that depends on
  // registers alone is formed first. Each source lane offers the value for
  // x = 0 and for x = 1, and a leaf lane their magnitudes as well. A lane
  // then picks its source column by the list size, which is decoded into a
  // one-hot register, and last takes x.
  logic [     LMAX-1:0][ MMAX-1:0] x_bits;
  logic [  LOG2_LMAX:0]            list_hot_q;
  logic [LOG2_MMAX-1:0]            symbol_mask_q;
  msg_t [    LANES-1:0]            keep_y;
  msg_t [    LANES-1:0]            flip_y;
  logic [    LANES-1:0][MAG_W-1:0] keep_mag;
  logic [    LANES-1:0][MAG_W-1:0] flip_mag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_hot_q    <= '0;
      symbol_mask_q <= '0;
    end else begin
      for (int l = 0; l <= LOG2_LMAX; l++) list_hot_q[l] <= (cfg_i.l_log2 == L_LOG2_W'(l));
      symbol_mask_q <= LOG2_MMAX'((1 << cfg_i.m_log2) - 1);
    end
  end

  always_comb begin
    for (int s = 0; s < LMAX; s++) begin
      x_bits[s] = symbol_code_bits(apply_active_i[s] ? apply_hyp_i[s] : '0, symbol_log2_q);
    end
  end

  // Slot of a lane, and column of the crossbar that feeds it from a source
  // slot, at a list of 2^l_log2 paths
  function automatic int unsigned lane_slot(int unsigned lane, int unsigned l_log2);
    return lane >> (LANE_IDX_W - l_log2);
  endfunction

  function automatic logic [XBAR_COLUMN_W-1:0] source_column(
      logic [LANE_IDX_W-1:0] lane, int unsigned l_log2, logic [SLOT_W-1:0] source);
    logic [LANE_IDX_W-1:0] base;
    logic [LANE_IDX_W-1:0] element;
    base    = LANE_IDX_W'(source) << (LANE_IDX_W - l_log2);
    element = lane & LANE_IDX_W'((1 << (LANE_IDX_W - l_log2)) - 1);
    return XBAR_COLUMN_W'((base | element) >> MIN_SLOT_LOG2);
  endfunction

  // Source values for x = 0 and x = 1
  for (genvar k = 0; k < LANES; k++) begin : g_ahead
    logic beta;

    assign beta        = ahead_beta_q[k] && !pu_ctl_q.leaf;
    assign keep_y[k]   = beta ? ahead_diff_q[k] : ahead_sum_q[k];
    assign flip_y[k]   = beta ? ahead_sum_q[k] : ahead_diff_q[k];
    assign keep_mag[k] = magnitude(keep_y[k]);
    assign flip_mag[k] = magnitude(flip_y[k]);
  end

  for (genvar j = 0; j < LANES; j++) begin : g_select
    localparam logic [LANE_IDX_W-1:0] LANE = LANE_IDX_W'(j);
    localparam logic [MIN_SLOT_LOG2-1:0] OFFSET = MIN_SLOT_LOG2'(j);

    logic [XBAR_COLUMN_W-1:0] column;
    logic [   LANE_IDX_W-1:0] source_lane;
    logic [   LANE_IDX_W-1:0] element;
    logic [    LOG2_MMAX-1:0] x_index;
    logic                     x_bit;
    logic                     in_node;
    logic                     flip;
    logic [        MAG_W-1:0] select_mag;

    // Column and x bit for each list size
    always_comb begin
      column = '0;
      x_bit  = 1'b0;
      for (int l = 0; l <= LOG2_LMAX; l++) begin
        column = column | ({XBAR_COLUMN_W{list_hot_q[l]}} &
                           source_column(LANE, l, apply_source_i[lane_slot(j, l)]));
        x_bit = x_bit | (list_hot_q[l] & x_bits[lane_slot(j, l)][x_index]);
      end
    end

    assign element     = LANE & lane_mask;
    assign x_index     = LOG2_MMAX'(j) & symbol_mask_q;
    assign in_node     = (32'(element) >> sel_size_log2_q) == '0;
    assign flip        = in_node && x_bit;
    assign source_lane = {column, OFFSET};
    assign select_y[j] = flip ? flip_y[source_lane] : keep_y[source_lane];
    assign select_mag  = flip ? flip_mag[source_lane] : keep_mag[source_lane];

    // A leaf takes its bit costs from the selected value
    assign leaf_y[j]   = pu_ctl_q.select ? select_y[j] : pu_y[j];
    assign leaf_mag[j] = pu_ctl_q.select ? select_mag : pu_mag[j];
  end

  // ==========================================================================
  // Leaf messages
  // ==========================================================================

  // Message k of path s sits in lane k of the slot, whose width depends on L.
  // A path at or beyond L has no slot, and its costs are never screened, so
  // it keeps the lanes of the largest list instead of a copy of a lower path.
  // That keeps each leaf lane to a few loads and most paths to one lane.
  function automatic int unsigned leaf_lane(int unsigned path, int unsigned l_log2, int unsigned k);
    int unsigned size_log2;
    size_log2 = (path < (1 << l_log2)) ? l_log2 : LOG2_LMAX;
    return (path << (LANE_IDX_W - size_log2)) + k;
  endfunction

  for (genvar s = 0; s < LMAX; s++) begin : g_leaf
    for (genvar k = 0; k < MMAX; k++) begin : g_msg
      always_comb begin
        msg_hard[s][k] = leaf_y[leaf_lane(s, LOG2_LMAX, k)][MSG_W-1];
        msg_mag[s][k]  = leaf_mag[leaf_lane(s, LOG2_LMAX, k)];
        for (int l = 0; l < LOG2_LMAX; l++) begin
          if (list_log2_q == L_LOG2_W'(l)) begin
            msg_hard[s][k] = leaf_y[leaf_lane(s, l, k)][MSG_W-1];
            msg_mag[s][k]  = leaf_mag[leaf_lane(s, l, k)];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Stage one
  // ==========================================================================

  // A bit costs the message magnitude where it differs from the hard
  // decision, and nothing otherwise. The four sums of a pair of messages
  // are therefore zero, either magnitude, or the sum of both, chosen by the
  // hard decisions, so a pair takes one adder.
  function automatic cost_t pair_cost(input logic [1:0] hard, input logic [MAG_W-1:0] first_mag,
                                      input logic [MAG_W-1:0] second_mag, input cost_t both_mag,
                                      input int unsigned hyp);
    logic take_first;
    logic take_second;
    take_first  = hard[0] ^ 1'((hyp % BIT_HYP) ^ (hyp / BIT_HYP));
    take_second = hard[1] ^ 1'(hyp / BIT_HYP);
    return take_first ? (take_second ? both_mag : COST_W'(first_mag))
                      : (take_second ? COST_W'(second_mag) : '0);
  endfunction

  for (genvar s = 0; s < LMAX; s++) begin : g_pair
    cost_t lo_both;
    cost_t hi_both;

    assign lo_both = COST_W'(msg_mag[s][0]) + COST_W'(msg_mag[s][1]);
    assign hi_both = COST_W'(msg_mag[s][2]) + COST_W'(msg_mag[s][3]);

    for (genvar v = 0; v < PAIR_HYP; v++) begin : g_hyp
      assign pair_lo[s][v] = pair_cost(msg_hard[s][1:0], msg_mag[s][0], msg_mag[s][1], lo_both, v);
      assign pair_hi[s][v] = pair_cost(msg_hard[s][3:2], msg_mag[s][2], msg_mag[s][3], hi_both, v);
    end

    always_ff @(posedge clk_i) begin
      if (stage_one) begin
        pair_lo_q[s] <= pair_lo[s];
        pair_hi_q[s] <= pair_hi[s];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (leaf_done) begin
      leaf_info_q <= pu_ctl_q.info;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_valid_q <= 1'b0;
    end else begin
      leaf_valid_q <= leaf_done;
    end
  end

  // ==========================================================================
  // Bit costs at M = 1
  // ==========================================================================

  // The message of each path is registered as sign and magnitude after the
  // lane select, so that neither a negate nor the select by list size lies
  // between the register and the ranking.
  logic [LMAX-1:0]            bit_hard_q;
  logic [LMAX-1:0][MAG_W-1:0] bit_mag_q;

  always_ff @(posedge clk_i) begin
    if (leaf_done && bit_mode_q) begin
      for (int s = 0; s < LMAX; s++) begin
        bit_hard_q[s] <= msg_hard[s][0];
        bit_mag_q[s]  <= msg_mag[s][0];
      end
    end
  end

  // ==========================================================================
  // Cost output
  // ==========================================================================

  // At M = 4 the stage-two sums are registered, so that neither the shared
  // adders nor the slot select of cfy_mask share a cycle with the ranking in
  // cfy_lpn. At M = 2 the stage-one register is the output, and at M = 1
  // the register of the leaf messages.
  cost_t     [LMAX-1:0][HYP_MAX-1:0] quad_cost;
  cost_t     [LMAX-1:0][HYP_MAX-1:0] quad_cost_q;
  logic                              quad_valid_q;
  sym_info_t                         quad_info_q;

  always_comb begin
    for (int s = 0; s < LMAX; s++) begin
      for (int h = 0; h < HYP_MAX; h++) begin
        quad_cost[s][h] = pu_comb[s*MIN_SLOT_LANES+QUAD_LANE+h/PU_ADDERS][h%PU_ADDERS];
      end
      if (leaf_info_q.all_frozen) begin
        quad_cost[s][0] = pu_comb[s*MIN_SLOT_LANES+ZERO_LANE][zero_adder];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_two_any) begin
      quad_cost_q <= quad_cost;
      quad_info_q <= leaf_info_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quad_valid_q <= 1'b0;
    end else begin
      quad_valid_q <= stage_two_any;
    end
  end

  always_comb begin
    cost_o       = '0;
    cost_valid_o = quad_mode_q ? quad_valid_q : leaf_valid_q;
    cost_info_o  = quad_mode_q ? quad_info_q : leaf_info_q;
    for (int s = 0; s < LMAX; s++) begin
      if (quad_mode_q) begin
        cost_o[s] = quad_cost_q[s];
      end else if (bit_mode_q) begin
        cost_o[s][0] = bit_hard_q[s] ? COST_W'(bit_mag_q[s]) : '0;
        cost_o[s][1] = bit_hard_q[s] ? '0 : COST_W'(bit_mag_q[s]);
      end else begin
        for (int h = 0; h < PAIR_HYP; h++) begin
          cost_o[s][h] = pair_lo_q[s][h];
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  localparam bit LANES_FIT = (QUAD_LANE + QUAD_LANES <= MIN_SLOT_LANES) && (QUAD_LANES == PAIR_HYP);
  localparam bit ZERO_FREE = (ZERO_LANE >= MMAX) && (ZERO_LANE < QUAD_LANE);

  `CFY_ELAB_ASSERT(g_lanes_chk, LANES_FIT && ZERO_FREE,
                   "cfy_mpu: the combination lanes must fit a narrowest slot")

  `CFY_ASSERT_KNOWN(a_cost_valid_known, cost_valid_o)
  `CFY_ASSERT(a_m_range, cost_valid_o |-> cfg_i.m_log2 <= M_LOG2_W'(LOG2_MMAX))
  `CFY_ASSERT(a_group_range,
              op_valid_i && op_group_en_i |-> lane_shift > LANE_LOG2_W'(L1_LANE_LOG2))
  `CFY_ASSERT(a_cost_range, cost_valid_o |-> cost_o[0][0] <= COST_W'(MMAX * MSG_MAX))
  `CFY_ASSERT_NEVER(a_leaf_group, op_valid_i && op_leaf_i && op_group_en_i)
  `CFY_ASSERT_NEVER(a_stage_two_busy, stage_two && pu_valid_q)
  `CFY_ASSERT(a_select_decided, pu_valid_q && pu_ctl_q.select |-> apply_valid_i)
  `CFY_ASSERT_NEVER(a_select_overlap, sel_valid_i && opnd_valid_q)
  `CFY_ASSERT_NEVER(a_pre_combining, pu_valid_q && pu_ctl_q.pre && stage_two_any)
  `CFY_ASSERT_NEVER(a_pre_group, op_valid_i && op_pre_i && (op_group_en_i || !op_func_i))
  `CFY_ASSERT(a_quad_mode_current,
              pu_valid_q |-> quad_mode_q == (cfg_i.m_log2 == M_LOG2_W'(LOG2_MMAX)))
  `CFY_ASSERT(a_bit_mode_current, pu_valid_q |-> bit_mode_q == (cfg_i.m_log2 == '0))
  `CFY_ASSERT(a_list_decoded,
              op_valid_i || pu_valid_q |-> list_hot_q == (LOG2_LMAX + 1)'(1) << cfg_i.l_log2)
  `CFY_ASSERT(a_symbol_decoded,
              op_valid_i || pu_valid_q |-> symbol_mask_q == LOG2_MMAX'((1 << cfg_i.m_log2) - 1))
  `CFY_ASSERT(
      a_cfg_current,
      op_valid_i || pu_valid_q |-> list_log2_q == cfg_i.l_log2 && symbol_log2_q == cfg_i.m_log2)

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.n_log2, cfg_i.q, cfg_i.k, cfg_i.crc_len, cfg_i.crc_poly,
                        cfg_i.crc_init, cfg_i.id, cfg_i.et_threshold, cfg_i.table_half,
                        cfg_i.tag, cfg_i.index, cfg_i.comb_updated, cfg_i.fast};

endmodule
