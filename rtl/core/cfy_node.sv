// ============================================================================
// cfy_node.sv : fast-node decoding inside the list
// ============================================================================

`include "cfy_assert.svh"

module cfy_node
  import cfy_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      cand_start_i,
    input core_cfg_t cfg_i,

    // node start from cfy_seq
    input logic                                      node_start_i,
    input node_class_e                               node_kind_i,
    input logic        [    LEVEL_W-1:0]             node_level_i,
    input logic        [NODE_SIZE_W-1:0]             node_size_log2_i,
    input logic        [      POS_W-1:0]             node_base_i,
    input logic                                      node_last_i,
    input logic        [       LMAX-1:0][SLOT_W-1:0] slot_of_pos_i,
    input logic        [       LMAX-1:0]             pos_active_i,

    // capture from the PU output register
    input logic                   cap_valid_i,
    input logic                   cap_last_i,
    input logic [      POS_W-1:0] cap_elem_i,
    input logic [ LANE_IDX_W-1:0] cap_lane_lo_i,
    input logic [LANE_LOG2_W-1:0] cap_width_log2_i,
    input msg_t [      LANES-1:0] pu_out_i,

    // steps to cfy_lpn, by list position
    output logic                      step_valid_o,
    output sym_info_t                 step_info_o,
    output pm_t       [LMAX-1:0]      step_upd_cost_o,
    output cost_t     [LMAX-1:0][1:0] step_cost_o,

    // survivors from cfy_lpn
    input logic                 surv_valid_i,
    input survivor_t [LMAX-1:0] surv_i,
    input sym_info_t            surv_info_i,

    // staging register to cfy_path and cfy_crc
    output logic        node_done_o,
    output logic        node_busy_o,
    output logic        stage_valid_o,
    output node_stage_t stage_o,
    input  logic        stage_path_taken_i,
    input  logic        stage_crc_taken_i
);

  localparam int unsigned MAG_W = MSG_W - 1;
  localparam int unsigned SUM_W = MAG_W + LOG2_NMAX - 1;
  localparam int unsigned STEP_W = $clog2(LMAX + 1);
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned ELEM_W = POS_W + 1;
  localparam int unsigned SPLIT_W = MAG_W + 1;

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_RUN,
    PHASE_END
  } node_phase_e;

  typedef enum logic [1:0] {
    STEP_UPDATE,
    STEP_REP,
    STEP_SPLIT
  } step_kind_e;

  localparam int unsigned COST_MAX = (1 << COST_W) - 1;

  function automatic pm_t saturate_pm(input logic [SUM_W-1:0] value);
    return (value > SUM_W'(PM_MAX)) ? pm_t'(PM_MAX) : pm_t'(value);
  endfunction

  function automatic cost_t saturate_cost(input pm_t value);
    return (value > PM_W'(COST_MAX)) ? cost_t'(COST_MAX) : cost_t'(value);
  endfunction

  // ==========================================================================
  // Candidate and node constants
  // ==========================================================================

  logic        [   L_LOG2_W-1:0] l_log2_q;
  logic        [   M_LOG2_W-1:0] m_log2_q;
  node_class_e                   kind_q;
  logic        [    LEVEL_W-1:0] level_q;
  logic        [NODE_SIZE_W-1:0] size_log2_q;
  logic        [      POS_W-1:0] base_q;
  logic                          last_q;
  logic        [     STEP_W-1:0] steps_q;
  logic        [     STEP_W-1:0] splits_q;
  logic        [     STEP_W-1:0] search_count_q;
  logic        [     STEP_W-1:0] start_splits;
  logic        [     STEP_W-1:0] start_steps;
  logic        [     STEP_W-1:0] start_search;
  logic        [     STEP_W-1:0] list_size;
  logic        [     STEP_W-1:0] node_cap;
  logic                          is_rate1;
  logic                          is_spc;
  logic                          is_rep;

  // The list size only changes at candidate start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l_log2_q <= '0;
      m_log2_q <= '0;
    end else if (cand_start_i) begin
      l_log2_q <= cfg_i.l_log2;
      m_log2_q <= cfg_i.m_log2;
    end
  end

  // A rate-0 node that does not end the codeword takes the short path. Its
  // one update leaves from a pipe of its own, so that the next node can be
  // captured behind it, and it writes no staging register.
  logic main_start;
  logic zero_start;

  assign zero_start = node_start_i && node_kind_i == NODE_RATE0 && !node_last_i;
  assign main_start = node_start_i && !zero_start;

  // Splits of the node: rate-1 takes min(L - 1, Nv), SPC min(L, Nv) - 1
  assign list_size = STEP_W'(1) << l_log2_q;
  assign node_cap  = (32'(node_size_log2_i) > LOG2_LMAX) ? STEP_W'(LMAX)
                                                         : STEP_W'(1) << node_size_log2_i;

  always_comb begin
    start_splits = '0;
    start_steps  = STEP_W'(1);
    start_search = '0;
    case (node_kind_i)
      NODE_RATE1: begin
        start_splits = (list_size - STEP_W'(1) < node_cap) ? list_size - STEP_W'(1) : node_cap;
        start_steps  = (start_splits == '0) ? STEP_W'(1) : start_splits;
        start_search = start_splits;
      end
      NODE_SPC: begin
        start_splits = ((list_size < node_cap) ? list_size : node_cap) - STEP_W'(1);
        start_steps  = start_splits + STEP_W'(1);
        start_search = start_splits + STEP_W'(1);
      end
      NODE_REP: begin
        start_steps = STEP_W'(2);
      end
      default: begin
        start_steps = STEP_W'(1);
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q         <= NODE_RATE0;
      steps_q        <= STEP_W'(1);
      splits_q       <= '0;
      search_count_q <= '0;
    end else if (cand_start_i) begin
      kind_q         <= NODE_RATE0;
      steps_q        <= STEP_W'(1);
      splits_q       <= '0;
      search_count_q <= '0;
    end else if (main_start) begin
      kind_q         <= node_kind_i;
      steps_q        <= start_steps;
      splits_q       <= start_splits;
      search_count_q <= start_search;
    end
  end

  always_ff @(posedge clk_i) begin
    if (node_start_i) begin
      level_q     <= node_level_i;
      size_log2_q <= node_size_log2_i;
      base_q      <= node_base_i;
      last_q      <= node_last_i;
    end
  end

  assign is_rate1 = (kind_q == NODE_RATE1);
  assign is_spc   = (kind_q == NODE_SPC);
  assign is_rep   = (kind_q == NODE_REP);

  // ==========================================================================
  // Capture
  // ==========================================================================

  // Lane k of every slot slice holds a node element when it lies in
  // [lo, lo + 2^width). The slice mask is formed once and repeated per slot.
  logic [   LANES-1:0]            slice_mask;
  logic [   LANES-1:0]            chunk_mask;
  logic [LANE_IDX_W:0]            chunk_end;
  logic [   LANES-1:0][MAG_W-1:0] chunk_mag;
  logic [   LANES-1:0]            chunk_hard;
  logic [   LANES-1:0][MAG_W-1:0] lane_mag_q;
  logic [   LANES-1:0]            hard_aligned_q;
  logic                           hard_ready_q;
  logic                           cap_zero;
  logic                           cap_zero_q;
  logic                           cap_first;
  logic                           zero_last;
  logic                           main_last;

  assign chunk_end = (LANE_IDX_W + 1)'(cap_lane_lo_i) + ((LANE_IDX_W + 1)'(1) << cap_width_log2_i);

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      slice_mask[k] = (LANE_IDX_W'(k) >= cap_lane_lo_i) && ((LANE_IDX_W + 1)'(k) < chunk_end);
    end
    chunk_mask = '0;
    for (int l = 0; l <= LOG2_LMAX; l++) begin
      if (l_log2_q == L_LOG2_W'(l)) begin
        for (int j = 0; j < LANES; j++) begin
          chunk_mask[j] = slice_mask[j&((LANES>>l)-1)];
        end
      end
    end
    for (int j = 0; j < LANES; j++) begin
      chunk_hard[j] = chunk_mask[j] && pu_out_i[j][MSG_W-1];
      chunk_mag[j]  = '0;
      if (chunk_mask[j]) begin
        chunk_mag[j] = pu_out_i[j][MSG_W-1] ? MAG_W'(-pu_out_i[j]) : MAG_W'(pu_out_i[j]);
      end
    end
  end

  // Chunks of a short-path node never mark the sums ready
  assign cap_zero  = node_start_i ? zero_start : cap_zero_q;
  assign cap_first = cap_valid_i && node_start_i;
  assign zero_last = cap_valid_i && cap_last_i && cap_zero && !cand_start_i;
  assign main_last = cap_valid_i && cap_last_i && !cap_zero && !cand_start_i;

  // The hard decisions of a node's last chunk are ready in the next cycle,
  // which is all that the one update of a rate-1 node without a split needs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_zero_q   <= 1'b0;
      hard_ready_q <= 1'b0;
    end else if (cand_start_i) begin
      cap_zero_q   <= 1'b0;
      hard_ready_q <= 1'b0;
    end else begin
      cap_zero_q   <= cap_zero;
      hard_ready_q <= main_last || (hard_ready_q && !node_start_i);
    end
  end

  // The magnitudes are kept for the searches after the first. The hard
  // decisions are kept shifted down by lo, so that element e of slot s sits
  // in bit s * W + e for the codeword.
  always_ff @(posedge clk_i) begin
    if (cap_valid_i) begin
      lane_mag_q     <= chunk_mag;
      hard_aligned_q <= chunk_hard >> cap_lane_lo_i;
    end
  end

  // ==========================================================================
  // Sums, parity and least-reliable positions, by slot
  // ==========================================================================

  logic                               node_clear;
  logic                               sums_ready;
  logic [   LMAX-1:0][     SUM_W-1:0] sum0;
  logic [   LMAX-1:0][     SUM_W-1:0] sum1;
  logic [   LMAX-1:0]                 parity;
  logic                               first_valid;
  logic [   LMAX-1:0][LANE_IDX_W-1:0] first_index;
  logic [   LMAX-1:0][     MAG_W-1:0] first_mag;
  logic                               queue_pop;
  logic [QUEUE_W-1:0]                 queue_count;
  logic [   LMAX-1:0][LANE_IDX_W-1:0] head_index;
  logic [   LMAX-1:0][     MAG_W-1:0] head_mag;
  logic [   LMAX-1:0][     MAG_W-1:0] next_mag;
  logic [ STEP_W-1:0]                 load_count;

  assign node_clear = cand_start_i || node_start_i;
  assign load_count = node_start_i ? start_search : search_count_q;

  cfy_node_sum #(
      .MAG_W(MAG_W),
      .SUM_W(SUM_W)
  ) u_sum (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (cand_start_i),
      .start_i     (node_start_i),
      .l_log2_i    (l_log2_q),
      .lane_valid_i(cap_valid_i),
      .lane_first_i(cap_first),
      .lane_last_i (main_last),
      .lane_mag_i  (chunk_mag),
      .lane_hard_i (chunk_hard),
      .ready_o     (sums_ready),
      .sum0_o      (sum0),
      .sum1_o      (sum1),
      .parity_o    (parity)
  );

  cfy_node_search #(
      .MAG_W(MAG_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_search (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (node_clear),
      .l_log2_i      (l_log2_q),
      .count_i       (search_count_q),
      .queue_first_i (is_rate1),
      .load_i        (main_last),
      .load_count_i  (load_count),
      .load_mask_i   (chunk_mask),
      .load_lane_lo_i(cap_lane_lo_i),
      .load_mag_i    (chunk_mag),
      .lane_mag_i    (lane_mag_q),
      .first_valid_o (first_valid),
      .first_index_o (first_index),
      .first_mag_o   (first_mag),
      .pop_i         (queue_pop),
      .queue_count_o (queue_count),
      .head_index_o  (head_index),
      .head_mag_o    (head_mag),
      .next_mag_o    (next_mag)
  );

  // ==========================================================================
  // Costs by slot
  // ==========================================================================

  pm_t        [LMAX-1:0]              sum0_sat;
  pm_t        [LMAX-1:0]              sum1_sat;
  pm_t        [LMAX-1:0]              slot_update;
  cost_t      [LMAX-1:0][        1:0] slot_rep;
  logic       [LMAX-1:0][  MAG_W-1:0] split_mag;
  logic       [LMAX-1:0][SPLIT_W-1:0] split_plus;
  logic       [LMAX-1:0][SPLIT_W-1:0] split_minus;
  cost_t      [LMAX-1:0][        1:0] slot_value;
  step_kind_e                         next_kind;
  logic                               split_ahead;

  // A split of an SPC node moves x at i_1 too. Its cost is m_t + m_1 while
  // x at i_1 still equals h, and m_t - m_1 after an odd number of moves.
  // The order of the search keeps m_t >= m_1. While a split is in flight,
  // the costs are those of the split after it.
  always_comb begin
    for (int g = 0; g < LMAX; g++) begin
      sum0_sat[g]    = saturate_pm(sum0[g]);
      sum1_sat[g]    = saturate_pm(sum1[g]);
      slot_rep[g][0] = '0;
      slot_rep[g][1] = '0;
      if (sum0_sat[g] <= sum1_sat[g]) begin
        slot_rep[g][1] = saturate_cost(sum1_sat[g] - sum0_sat[g]);
      end else begin
        slot_rep[g][0] = saturate_cost(sum0_sat[g] - sum1_sat[g]);
      end
      case (kind_q)
        NODE_RATE0: slot_update[g] = sum0_sat[g];
        NODE_REP:   slot_update[g] = (sum0_sat[g] <= sum1_sat[g]) ? sum0_sat[g] : sum1_sat[g];
        NODE_SPC:   slot_update[g] = parity[g] ? PM_W'(first_mag[g]) : '0;
        default:    slot_update[g] = '0;
      endcase
      split_mag[g]   = split_ahead ? next_mag[g] : head_mag[g];
      split_plus[g]  = SPLIT_W'(split_mag[g]) + SPLIT_W'(first_mag[g]);
      split_minus[g] = SPLIT_W'(split_mag[g]) - SPLIT_W'(first_mag[g]);
      case (next_kind)
        STEP_UPDATE: slot_value[g] = (2 * COST_W)'(slot_update[g]);
        STEP_REP:    slot_value[g] = slot_rep[g];
        default: begin
          if (is_spc) begin
            slot_value[g][0] = cost_t'(split_plus[g]);
            slot_value[g][1] = cost_t'(split_minus[g]);
          end else begin
            slot_value[g][0] = cost_t'(split_mag[g]);
            slot_value[g][1] = cost_t'(split_mag[g]);
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Paths of the node, by list position
  // ==========================================================================

  // Every position records the node-start position it descends from, that
  // position's slot (where its sums and least-reliable positions are kept),
  // whether x at i_1 differs from h (SPC) and the REP decision.
  logic  [LMAX-1:0]                 active_q;
  logic  [LMAX-1:0][    SLOT_W-1:0] origin_q;
  logic  [LMAX-1:0][    SLOT_W-1:0] origin_slot_q;
  logic  [LMAX-1:0]                 moved_q;
  logic  [LMAX-1:0]                 rep_value_q;
  logic  [LMAX-1:0]                 active_d;
  logic  [LMAX-1:0][    SLOT_W-1:0] origin_d;
  logic  [LMAX-1:0][    SLOT_W-1:0] origin_slot_d;
  logic  [LMAX-1:0]                 moved_d;
  logic  [LMAX-1:0]                 rep_value_d;

  // Per position, the values of its origin slot. A split's costs are those
  // of a new position taken from p with hypothesis v.
  cost_t [LMAX-1:0][           1:0] pos_value;
  pm_t   [LMAX-1:0]                 pos_update;
  cost_t [LMAX-1:0][           1:0] pos_table;
  logic  [LMAX-1:0][LANE_IDX_W-1:0] pos_index;
  logic  [LMAX-1:0][LANE_IDX_W-1:0] pos_first;
  logic  [LMAX-1:0]                 pos_parity;

  always_comb begin
    for (int p = 0; p < LMAX; p++) begin
      pos_value[p]  = slot_value[origin_slot_q[p]];
      pos_index[p]  = head_index[origin_slot_q[p]];
      pos_first[p]  = first_index[origin_slot_q[p]];
      pos_parity[p] = parity[origin_slot_q[p]];
      pos_update[p] = PM_W'(pos_value[p]);
      for (int v = 0; v < 2; v++) begin
        pos_table[p][v] = pos_value[p][moved_q[p]^v[0]];
      end
    end
  end

  // ==========================================================================
  // Step sequencer
  // ==========================================================================

  node_phase_e                   phase_q;
  logic        [STEP_W-1:0]      sent_q;
  logic                          table_ok_q;
  cost_t       [  LMAX-1:0][1:0] table_q;
  logic                          next_ready;
  logic                          more_steps;
  logic                          released;
  logic                          released_split;
  logic                          released_last;
  logic                          direct_go;
  logic                          table_go;
  logic                          send;
  logic                          x_init;
  logic                          stage_valid;

  // Steps in flight are updates, which keep every position in place, and
  // at most one decision behind them. Node survivors come back in order, so
  // they go to the oldest: the updates of short-path nodes, the update of
  // this node, then its decision.
  localparam int unsigned ZERO_STAGES = 3;
  localparam int unsigned ZERO_FLIGHTS = 2;
  localparam int unsigned ZERO_FLIGHT_W = $clog2(ZERO_FLIGHTS + 1);

  logic [ZERO_FLIGHT_W-1:0] zero_flight_q;
  logic [  ZERO_STAGES-1:0] zero_pipe_q;
  logic                     upd_flight_q;
  logic                     dec_flight_q;
  step_kind_e               dec_kind_q;
  logic                     node_surv;
  logic                     zero_go;
  logic                     zero_released;
  logic                     upd_released;

  assign node_surv     = surv_valid_i && surv_info_i.node && !cand_start_i;
  assign zero_released = node_surv && zero_flight_q != '0;
  assign upd_released  = node_surv && zero_flight_q == '0 && upd_flight_q;
  assign released      = node_surv && zero_flight_q == '0 && !upd_flight_q && dec_flight_q;

  assign more_steps     = (sent_q < steps_q);
  assign released_split = released && (dec_kind_q == STEP_SPLIT);
  assign released_last  = !more_steps && (released || (upd_released && !dec_flight_q));
  assign split_ahead    = dec_flight_q && (dec_kind_q == STEP_SPLIT);

  always_comb begin
    if (sent_q == '0 && !(is_rate1 && splits_q != '0)) begin
      next_kind = STEP_UPDATE;
    end else if (is_rep) begin
      next_kind = STEP_REP;
    end else begin
      next_kind = STEP_SPLIT;
    end
    case (next_kind)
      STEP_UPDATE: next_ready = is_rate1 ? hard_ready_q : sums_ready && (!is_spc || first_valid);
      STEP_REP:    next_ready = 1'b1;
      default:     next_ready = (queue_count != '0);
    endcase
  end

  // A step is formed from the registered list state when no decision is in
  // flight, and once the staging register of the node before has been
  // taken, so that no survivors reach cfy_path and cfy_crc before it. An
  // update keeps every position in place, so the step after it leaves in
  // the next cycle, behind it. The step after a split is taken from the
  // costs prepared for every survivor source and hypothesis, when they were
  // ready before the release; otherwise one cycle later.
  //
  // The first step of a node captured right behind a short-path node can be
  // ready before that node's update has left. It waits, so that the updates
  // leave in walk order.
  assign direct_go = (phase_q == PHASE_RUN) && more_steps && next_ready && !dec_flight_q
                     && !stage_valid && (zero_pipe_q == '0);
  assign table_go = released_split && more_steps && table_ok_q;
  assign send = direct_go || table_go;
  assign x_init = direct_go && (sent_q == '0) && (is_rate1 || is_spc);
  assign queue_pop = released_split;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= PHASE_IDLE;
      sent_q       <= '0;
      upd_flight_q <= 1'b0;
      dec_flight_q <= 1'b0;
      dec_kind_q   <= STEP_SPLIT;
      table_ok_q   <= 1'b0;
    end else if (cand_start_i) begin
      phase_q      <= PHASE_IDLE;
      sent_q       <= '0;
      upd_flight_q <= 1'b0;
      dec_flight_q <= 1'b0;
      dec_kind_q   <= STEP_SPLIT;
      table_ok_q   <= 1'b0;
    end else begin
      table_ok_q <= split_ahead && !released && more_steps
                    && (queue_count == QUEUE_W'(QUEUE_DEPTH));
      if (main_start) begin
        phase_q <= PHASE_RUN;
        sent_q  <= '0;
      end else if (released_last) begin
        phase_q <= PHASE_END;
      end else if (phase_q == PHASE_END) begin
        phase_q <= PHASE_IDLE;
      end
      if (send) begin
        sent_q <= sent_q + STEP_W'(1);
      end
      if (send && !table_go && next_kind == STEP_UPDATE) begin
        upd_flight_q <= 1'b1;
      end else if (upd_released) begin
        upd_flight_q <= 1'b0;
      end
      if (send && (table_go || next_kind != STEP_UPDATE)) begin
        dec_flight_q <= 1'b1;
        dec_kind_q   <= table_go ? STEP_SPLIT : next_kind;
      end else if (released) begin
        dec_flight_q <= 1'b0;
      end
    end
  end

  // Costs of the step after the split in flight, for a new position taken
  // from position p with hypothesis v
  always_ff @(posedge clk_i) begin
    table_q <= pos_table;
  end

  // ==========================================================================
  // Short-path update
  // ==========================================================================

  // The update of a short-path node is formed two cycles after its last
  // capture, in the one cycle in which the sums hold its chunks, from the
  // positions and slots registered at its start. No decision comes between
  // its start and its update, so a node that starts behind it registers the
  // same positions and slots. The update is held one cycle before the step
  // register, because the scheduler and the staging register take-up count
  // on it leaving four cycles after the capture.
  logic      [ZERO_STAGES-1:0][SYM_W-1:0] zero_symbol_q;
  logic      [      SYM_W-1:0]            zero_symbol;
  logic      [      SYM_W-1:0]            zero_start_symbol_q;
  sym_info_t                              zero_info;
  pm_t       [       LMAX-1:0]            zero_upd;
  pm_t       [       LMAX-1:0]            zero_upd_q;

  assign zero_symbol = node_start_i ? SYM_W'(node_base_i >> m_log2_q) : zero_start_symbol_q;
  assign zero_go     = zero_pipe_q[ZERO_STAGES-1] && !cand_start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_pipe_q   <= '0;
      zero_flight_q <= '0;
    end else if (cand_start_i) begin
      zero_pipe_q   <= '0;
      zero_flight_q <= '0;
    end else begin
      zero_pipe_q   <= {zero_pipe_q[ZERO_STAGES-2:0], zero_last};
      zero_flight_q <= zero_flight_q + ZERO_FLIGHT_W'(zero_go) - ZERO_FLIGHT_W'(zero_released);
    end
  end

  always_ff @(posedge clk_i) begin
    if (node_start_i) zero_start_symbol_q <= zero_symbol;
    zero_symbol_q <= {zero_symbol_q[ZERO_STAGES-2:0], zero_symbol};
    if (zero_pipe_q[ZERO_STAGES-2]) begin
      zero_upd_q <= zero_upd;
    end
  end

  always_comb begin
    zero_info            = '0;
    zero_info.node       = 1'b1;
    zero_info.node_end   = 1'b1;
    zero_info.symbol     = zero_symbol_q[ZERO_STAGES-1];
    zero_info.all_frozen = 1'b1;
    zero_info.frozen     = '1;
    for (int p = 0; p < LMAX; p++) begin
      zero_upd[p] = active_q[p] ? sum0_sat[origin_slot_q[p]] : '0;
    end
  end

  // ==========================================================================
  // Step register
  // ==========================================================================

  logic                       step_valid_q;
  sym_info_t                  step_info_q;
  pm_t        [LMAX-1:0]      step_upd_q;
  cost_t      [LMAX-1:0][1:0] step_cost_q;
  sym_info_t                  step_info;
  pm_t        [LMAX-1:0]      step_upd;
  cost_t      [LMAX-1:0][1:0] step_cost;
  step_kind_e                 send_kind;

  assign send_kind = table_go ? STEP_SPLIT : next_kind;

  always_comb begin
    step_info.node       = 1'b1;
    step_info.node_end   = (sent_q + STEP_W'(1) == steps_q);
    step_info.symbol     = SYM_W'(base_q >> m_log2_q);
    step_info.all_frozen = (send_kind == STEP_UPDATE);
    step_info.frozen     = (send_kind == STEP_UPDATE) ? '1 : ~MMAX'(1);
    step_info.last       = last_q && step_info.node_end;
    for (int p = 0; p < LMAX; p++) begin
      step_upd[p]     = '0;
      step_cost[p][0] = '0;
      step_cost[p][1] = '0;
      if (table_go) begin
        if (surv_i[p].active) begin
          step_cost[p][1] = table_q[surv_i[p].source][surv_i[p].hyp[0]];
        end
      end else if (active_q[p]) begin
        case (next_kind)
          STEP_UPDATE: step_upd[p] = pos_update[p];
          STEP_REP:    step_cost[p] = pos_value[p];
          default:     step_cost[p][1] = pos_table[p][0];
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= (send || zero_go) && !cand_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (zero_go) begin
      step_info_q <= zero_info;
      step_upd_q  <= zero_upd_q;
      step_cost_q <= '0;
    end else if (send) begin
      step_info_q <= step_info;
      step_upd_q  <= step_upd;
      step_cost_q <= step_cost;
    end
  end

  assign step_valid_o    = step_valid_q;
  assign step_info_o     = step_info_q;
  assign step_upd_cost_o = step_upd_q;
  assign step_cost_o     = step_cost_q;

  // ==========================================================================
  // List state through the survivors
  // ==========================================================================

  always_comb begin
    active_d      = active_q;
    origin_d      = origin_q;
    origin_slot_d = origin_slot_q;
    moved_d       = moved_q;
    rep_value_d   = rep_value_q;
    if (x_init) begin
      moved_d = is_spc ? pos_parity : '0;
    end
    if (released) begin
      for (int p = 0; p < LMAX; p++) begin
        active_d[p]      = surv_i[p].active;
        origin_d[p]      = origin_q[surv_i[p].source];
        origin_slot_d[p] = origin_slot_q[surv_i[p].source];
        moved_d[p]       = moved_q[surv_i[p].source] ^ (is_spc && surv_i[p].hyp[0]);
        rep_value_d[p]   = surv_i[p].hyp[0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
    end else if (cand_start_i) begin
      active_q <= '0;
    end else if (node_start_i) begin
      active_q <= pos_active_i;
    end else begin
      active_q <= active_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (node_start_i) begin
      for (int p = 0; p < LMAX; p++) begin
        origin_q[p] <= SLOT_W'(p);
      end
      origin_slot_q <= slot_of_pos_i;
      moved_q       <= '0;
      rep_value_q   <= '0;
    end else begin
      origin_q      <= origin_d;
      origin_slot_q <= origin_slot_d;
      moved_q       <= moved_d;
      rep_value_q   <= rep_value_d;
    end
  end

  // ==========================================================================
  // Codewords
  // ==========================================================================

  // The codeword of position p is kept in bits p * W to p * W + W - 1, with
  // element e in bit p * W + e, so the L codewords fill the LANES bits.
  logic [LANES-1:0]                 x_q;
  logic [LANES-1:0]                 x_base;
  logic [LANES-1:0]                 x_flip;
  logic [LANES-1:0]                 x_next;
  logic [ LMAX-1:0][    SLOT_W-1:0] x_source;
  logic [ LMAX-1:0]                 x_move;
  logic [ LMAX-1:0][LANE_IDX_W-1:0] flip_index;
  logic                             flip_first;

  // A split takes the codeword of each survivor's source and moves the
  // split's bits on a flip. The first step starts every codeword the same
  // way, from h of the position's own slot, with i_1 moved on odd parity
  // (SPC).
  always_comb begin
    x_base     = x_init ? hard_aligned_q : x_q;
    flip_first = is_spc && !x_init;
    for (int p = 0; p < LMAX; p++) begin
      x_source[p]   = x_init ? origin_slot_q[p] : surv_i[p].source;
      x_move[p]     = x_init ? (is_spc && pos_parity[p]) : surv_i[p].hyp[0];
      flip_index[p] = x_init ? first_index[p] : pos_index[p];
    end
  end

  always_comb begin
    x_flip = '0;
    x_next = '0;
    for (int l = 0; l <= LOG2_LMAX; l++) begin
      if (l_log2_q == L_LOG2_W'(l)) begin
        for (int b = 0; b < (1 << l); b++) begin
          for (int e = 0; e < (LANES >> l); e++) begin
            x_flip[b*(LANES>>l)+e] = (flip_index[b] == LANE_IDX_W'(e))
                                     || (flip_first && pos_first[b] == LANE_IDX_W'(e));
          end
        end
        for (int p = 0; p < (1 << l); p++) begin
          for (int e = 0; e < (LANES >> l); e++) begin
            x_next[p*(LANES>>l)+e] =
                x_base[(32'(x_source[p])&((1<<l)-1))*(LANES>>l)+e]
                ^ (x_move[p] && x_flip[(32'(x_source[p])&((1<<l)-1))*(LANES>>l)+e]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (x_init || released_split) begin
      x_q <= x_next;
    end
  end

  // ==========================================================================
  // Node end and staging register
  // ==========================================================================

  logic stage_write;

  assign stage_write = (phase_q == PHASE_END);

  cfy_node_stage u_stage (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cand_start_i(cand_start_i),
      .l_log2_i    (l_log2_q),
      .write_i     (stage_write),
      .kind_i      (kind_q),
      .level_i     (level_q),
      .size_log2_i (size_log2_q),
      .base_i      (base_q),
      .last_i      (last_q),
      .active_i    (active_q),
      .origin_i    (origin_q),
      .x_i         (x_q),
      .rep_value_i (rep_value_q),
      .path_taken_i(stage_path_taken_i),
      .crc_taken_i (stage_crc_taken_i),
      .done_o      (node_done_o),
      .valid_o     (stage_valid),
      .stage_o     (stage_o)
  );

  assign node_busy_o   = stage_valid;
  assign stage_valid_o = stage_valid;

  logic            unused_inputs;
  logic [LMAX-1:0] unused_hyp;

  always_comb begin
    for (int p = 0; p < LMAX; p++) begin
      unused_hyp[p] = ^surv_i[p].hyp[HYP_W-1:1];
    end
  end

  assign unused_inputs = ^{cfg_i.n_log2, cfg_i.q, cfg_i.k, cfg_i.crc_len, cfg_i.crc_poly,
                           cfg_i.crc_init, cfg_i.id, cfg_i.et_threshold, cfg_i.table_half,
                           cfg_i.tag, cfg_i.index, cfg_i.comb_updated, cfg_i.fast, cap_elem_i,
                           surv_info_i.symbol, surv_info_i.frozen, surv_info_i.last, unused_hyp};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ASSERT_NEVER(a_start_busy, node_start_i && !cand_start_i && phase_q != PHASE_IDLE)
  `CFY_ASSERT_NEVER(a_zero_with_step, zero_go && send)
  `CFY_ASSERT_NEVER(a_zero_flights, zero_go && zero_flight_q == ZERO_FLIGHT_W'(ZERO_FLIGHTS)
                                    && !zero_released)
  `CFY_ASSERT(a_zero_surv_kind, zero_released |-> surv_info_i.all_frozen && surv_info_i.node_end)
  `CFY_ASSERT(a_start_kind,
              node_start_i |-> node_kind_i inside {NODE_RATE0, NODE_RATE1, NODE_REP, NODE_SPC})
  `CFY_ASSERT(a_start_with_capture, node_start_i |-> cap_valid_i)
  `CFY_ASSERT_NEVER(a_capture_idle,
                   cap_valid_i && !node_start_i && !cap_zero_q && phase_q != PHASE_RUN)
  `CFY_ASSERT_NEVER(a_step_beside_stage, (send || zero_go) && stage_valid)
  `CFY_ASSERT(a_capture_slice, cap_valid_i |-> 32'(chunk_end) <= (32'(LANES) >> l_log2_q))
  `CFY_ASSERT_NEVER(a_surv_unexpected,
                   node_surv && zero_flight_q == '0 && !upd_flight_q && !dec_flight_q)
  `CFY_ASSERT_NEVER(a_surv_other, surv_valid_i && !surv_info_i.node
                                  && (zero_flight_q != '0 || upd_flight_q || dec_flight_q))
  `CFY_ASSERT(a_upd_kind, upd_released |-> surv_info_i.all_frozen)
  `CFY_ASSERT(a_dec_kind, released |-> !surv_info_i.all_frozen)
  `CFY_ASSERT(a_surv_end, upd_released || released |-> surv_info_i.node_end == released_last)
  `CFY_ASSERT_NEVER(a_send_in_flight, send && dec_flight_q && !released)
  `CFY_ASSERT_NEVER(a_update_twice, send && !table_go && next_kind == STEP_UPDATE && upd_flight_q)
  `CFY_ASSERT(a_end_released, stage_write |-> !upd_flight_q && !dec_flight_q && sent_q == steps_q)
  `CFY_ASSERT_KNOWN(a_known_ctrl, {
                    node_start_i, cap_valid_i, surv_valid_i, step_valid_o, node_done_o,
                    stage_valid_o, stage_path_taken_i, stage_crc_taken_i})

  // The least-reliable order makes every SPC split cost m_t -/+ m_1 >= 0
  for (genvar p = 0; p < LMAX; p++) begin : g_chk_order
    `CFY_ASSERT(a_split_order,
                send && is_spc && send_kind == STEP_SPLIT && !table_go && active_q[p]
                |-> head_mag[origin_slot_q[p]] >= first_mag[origin_slot_q[p]])
  end

  // Least-reliable positions lie inside the node
  for (genvar s = 0; s < LMAX; s++) begin : g_chk_index
    `CFY_ASSERT(a_first_index, first_valid && (32'(s) >> l_log2_q) == 0
                               |-> 32'(first_index[s]) < (32'd1 << size_log2_q))
    `CFY_ASSERT(a_head_index, queue_count != '0 && (32'(s) >> l_log2_q) == 0
                              |-> 32'(head_index[s]) < (32'd1 << size_log2_q))
  end

`ifdef CFY_ASSERT_ENABLED
  // Rate-1 and SPC nodes come in one chunk, and the chunks of a node hold
  // exactly its elements in order. In the start cycle the node's kind and
  // size come from the start inputs and the count from zero.
  logic        [ELEM_W-1:0] elements_q;
  logic        [ELEM_W-1:0] elements_before;
  logic        [ELEM_W-1:0] elements_next;
  logic        [ELEM_W-1:0] node_elements;
  node_class_e              cap_kind;
  logic                     captured_q;
  logic        [       2:0] wait_q;
  logic                     stage_held_q;

  assign elements_before = node_start_i ? '0 : elements_q;
  assign elements_next   = elements_before + (ELEM_W'(1) << cap_width_log2_i);
  assign node_elements   = ELEM_W'(1) << (node_start_i ? node_size_log2_i : size_log2_q);
  assign cap_kind        = node_start_i ? node_kind_i : kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elements_q   <= '0;
      captured_q   <= 1'b0;
      wait_q       <= '0;
      stage_held_q <= 1'b0;
    end else begin
      if (node_start_i || cand_start_i) begin
        elements_q <= cap_valid_i ? (ELEM_W'(1) << cap_width_log2_i) : '0;
      end else if (cap_valid_i) begin
        elements_q <= elements_next;
      end
      if (node_start_i || cand_start_i) begin
        captured_q <= cap_valid_i && cap_last_i;
      end else if (cap_valid_i && cap_last_i) begin
        captured_q <= 1'b1;
      end
      stage_held_q <= main_last ? stage_valid : (stage_held_q || stage_valid);
      if (main_last) begin
        wait_q <= 3'd1;
      end else if (wait_q != '0 && wait_q != '1) begin
        wait_q <= wait_q + 3'd1;
      end
    end
  end

  `CFY_ASSERT(a_capture_single,
              cap_valid_i && !cap_zero && cap_kind inside {NODE_RATE1, NODE_SPC}
              |-> cap_last_i && elements_before == '0)
  `CFY_ASSERT(a_capture_count, cap_valid_i && cap_last_i |-> elements_next == node_elements)
  `CFY_ASSERT(
      a_capture_elem,
      cap_valid_i |-> ELEM_W'(cap_elem_i) == elements_before && elements_next <= node_elements)
  `CFY_ASSERT_NEVER(a_capture_after_last, cap_valid_i && !node_start_i && captured_q)
  `CFY_ASSERT_NEVER(a_first_step_late,
                   wait_q == 3'd4 && sent_q == '0 && phase_q == PHASE_RUN && !stage_held_q)
  `CFY_ASSERT_NEVER(a_step_before_capture, send && sent_q == '0 && !captured_q)

  // The short-path update reads the sums ZERO_STAGES - 1 cycles after its
  // node's last capture, which matches the depth of cfy_node_sum only by
  // count. Chunks are numbered as they are captured and as the sums take
  // them, and the update must find its own last chunk the latest one taken.
  localparam int unsigned CHUNK_SEQ_W = 3;

  logic [CHUNK_SEQ_W-1:0]                  captured_seq_q;
  logic [CHUNK_SEQ_W-1:0]                  summed_seq_q;
  logic [ZERO_STAGES-2:0][CHUNK_SEQ_W-1:0] zero_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      captured_seq_q <= '0;
      summed_seq_q   <= '0;
    end else if (cand_start_i) begin
      captured_seq_q <= '0;
      summed_seq_q   <= '0;
    end else begin
      if (cap_valid_i) begin
        captured_seq_q <= captured_seq_q + CHUNK_SEQ_W'(1);
      end
      if (u_sum.group_valid_q) begin
        summed_seq_q <= summed_seq_q + CHUNK_SEQ_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    zero_seq_q <= {zero_seq_q[ZERO_STAGES-3:0], captured_seq_q + CHUNK_SEQ_W'(1)};
  end

  `CFY_ASSERT(a_zero_sums_loaded,
             zero_pipe_q[ZERO_STAGES-2] && !cand_start_i |-> summed_seq_q == zero_seq_q[ZERO_STAGES-2])
  `CFY_ASSERT_NEVER(a_chunks_in_flight,
                   captured_seq_q - summed_seq_q > CHUNK_SEQ_W'(ZERO_STAGES - 1))

  // Every SPC codeword has even parity
  logic [LMAX-1:0] x_parity;

  always_comb begin
    x_parity = '0;
    for (int l = 0; l <= LOG2_LMAX; l++) begin
      if (l_log2_q == L_LOG2_W'(l)) begin
        for (int p = 0; p < (1 << l); p++) begin
          for (int e = 0; e < (LANES >> l); e++) begin
            x_parity[p] = x_parity[p] ^ x_q[p*(LANES>>l)+e];
          end
        end
      end
    end
  end

  `CFY_ASSERT(a_spc_parity, stage_write && is_spc |-> (x_parity & active_q) == '0)
`endif

  `CFY_COVER(c_table_go, table_go)
  `CFY_COVER(c_direct_after_split, direct_go && sent_q > STEP_W'(1) && is_rate1)

endmodule
