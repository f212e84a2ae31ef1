// ============================================================================
// cfy_node_search.sv : least-reliable positions of a fast node
// ============================================================================

`include "cfy_assert.svh"

// One search takes two cycles: the 16-lane groups, then the slot segments.
// Each one removes the lane found by the one before, so the positions come
// out in ascending order of (magnitude, element). The groups of the first
// search are taken from the chunk in its capture cycle.
module cfy_node_search
  import cfy_pkg::*;
#(
    parameter int unsigned MAG_W = MSG_W - 1,
    parameter int unsigned DEPTH = 2
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       clear_i,
    input  logic [       L_LOG2_W-1:0]                 l_log2_i,
    // node constants, from node start
    input  logic [ $clog2(LMAX+1)-1:0]                 count_i,
    input  logic                                       queue_first_i,
    // captured chunk
    input  logic                                       load_i,
    input  logic [ $clog2(LMAX+1)-1:0]                 load_count_i,
    input  logic [          LANES-1:0]                 load_mask_i,
    input  logic [     LANE_IDX_W-1:0]                 load_lane_lo_i,
    input  logic [          LANES-1:0][     MAG_W-1:0] load_mag_i,
    // captured chunk, registered
    input  logic [          LANES-1:0][     MAG_W-1:0] lane_mag_i,
    // positions by slot, element index within the node
    output logic                                       first_valid_o,
    output logic [           LMAX-1:0][LANE_IDX_W-1:0] first_index_o,
    output logic [           LMAX-1:0][     MAG_W-1:0] first_mag_o,
    input  logic                                       pop_i,
    output logic [$clog2(DEPTH+1)-1:0]                 queue_count_o,
    output logic [           LMAX-1:0][LANE_IDX_W-1:0] head_index_o,
    output logic [           LMAX-1:0][     MAG_W-1:0] head_mag_o,
    output logic [           LMAX-1:0][     MAG_W-1:0] next_mag_o
);

  localparam int unsigned GROUPS = LMAX;
  localparam int unsigned GROUP_LANES = MIN_SLOT_LANES;
  localparam int unsigned GROUP_LOG2 = MIN_SLOT_LOG2;
  localparam int unsigned COUNT_W = $clog2(LMAX + 1);
  localparam int unsigned QUEUE_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic                  valid;
    logic [MAG_W-1:0]      mag;
    logic [LANE_IDX_W-1:0] lane;
  } candidate_t;

  // Lower lanes win ties, so the left operand is taken unless the right one
  // is strictly smaller. The right operand's lane gains the bit of its half.
  function automatic candidate_t pick(input candidate_t left, input candidate_t right,
                                      input int unsigned half_log2);
    candidate_t result;
    if (left.valid && (!right.valid || left.mag <= right.mag)) begin
      result = left;
    end else begin
      result = right;
      result.lane = right.lane | LANE_IDX_W'(1 << half_log2);
    end
    return result;
  endfunction

  typedef candidate_t [GROUPS-1:0] group_best_t;

  // Best lane of each 16-lane group among those in the mask
  function automatic group_best_t best_by_group(input logic [LANES-1:0] mask,
                                                input logic [LANES-1:0][MAG_W-1:0] mag);
    group_best_t                  best;
    candidate_t [GROUP_LANES-1:0] tree;
    for (int g = 0; g < GROUPS; g++) begin
      for (int k = 0; k < GROUP_LANES; k++) begin
        tree[k].valid = mask[g*GROUP_LANES+k];
        tree[k].mag   = mag[g*GROUP_LANES+k];
        tree[k].lane  = '0;
      end
      for (int d = 1; d <= GROUP_LOG2; d++) begin
        for (int i = 0; i < (GROUP_LANES >> d); i++) begin
          tree[i] = pick(tree[2*i], tree[2*i+1], d - 1);
        end
      end
      best[g] = tree[0];
    end
    return best;
  endfunction

  // ==========================================================================
  // Control
  // ==========================================================================

  logic                  armed_q;
  logic                  segment_q;
  logic [   COUNT_W-1:0] done_q;
  logic                  found_valid_q;
  logic [     LANES-1:0] mask_q;
  logic [LANE_IDX_W-1:0] lane_lo_q;
  logic [   QUEUE_W-1:0] queue_count_q;
  logic                  group_step;
  logic                  first_step;
  logic                  restart;
  logic                  queue_room;
  logic                  to_queue;

  // The first position goes to the queue too, unless the node uses it apart
  // from the splits. No search runs at a load, so the queue has room for the
  // first.
  assign to_queue   = (done_q != '0) || queue_first_i;
  assign queue_room = !to_queue || (queue_count_q < QUEUE_W'(DEPTH));
  assign restart    = load_i || clear_i;
  assign first_step = load_i && (load_count_i != '0);
  assign group_step = armed_q && !segment_q && (done_q < count_i) && queue_room && !restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q       <= 1'b0;
      segment_q     <= 1'b0;
      done_q        <= '0;
      found_valid_q <= 1'b0;
    end else if (clear_i) begin
      armed_q       <= load_i;
      segment_q     <= first_step;
      done_q        <= '0;
      found_valid_q <= 1'b0;
    end else begin
      if (load_i) begin
        armed_q <= 1'b1;
      end
      segment_q <= group_step || first_step;
      if (group_step || first_step) begin
        found_valid_q <= 1'b0;
      end
      if (segment_q) begin
        done_q        <= done_q + COUNT_W'(1);
        found_valid_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Groups of 16 lanes
  // ==========================================================================

  group_best_t                                  group_q;
  group_best_t                                  group_best;
  group_best_t                                  load_best;
  logic       [      LANES-1:0]                 found;
  logic       [      LANES-1:0]                 mask_left;
  logic       [       LMAX-1:0]                 result_valid_q;
  logic       [       LMAX-1:0][LANE_IDX_W-1:0] result_lane_q;

  // The lane found last is the best lane of the group that won its slot.
  // The group registers hold it until this stage runs again.
  logic       [     GROUPS-1:0]                 group_won;

  always_comb begin
    group_won = '0;
    for (int l = 0; l <= LOG2_LMAX; l++) begin
      if (l_log2_i == L_LOG2_W'(l)) begin
        for (int g = 0; g < GROUPS; g++) begin
          group_won[g] = result_valid_q[g>>(LOG2_LMAX-l)]
                         && (result_lane_q[g>>(LOG2_LMAX-l)] >> GROUP_LOG2)
                            == LANE_IDX_W'(g & ((GROUPS >> l) - 1));
        end
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      for (int k = 0; k < GROUP_LANES; k++) begin
        found[g*GROUP_LANES+k] = group_won[g] && group_q[g].lane[GROUP_LOG2-1:0] == GROUP_LOG2'(k);
      end
    end
    mask_left = found_valid_q ? (mask_q & ~found) : mask_q;
  end

  // The first search takes the chunk as it is captured
  assign group_best = best_by_group(mask_left, lane_mag_i);
  assign load_best  = best_by_group(load_mask_i, load_mag_i);

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      mask_q    <= load_mask_i;
      lane_lo_q <= load_lane_lo_i;
    end else if (group_step) begin
      mask_q <= mask_left;
    end
    if (first_step) begin
      group_q <= load_best;
    end else if (group_step) begin
      group_q <= group_best;
    end
  end

  // ==========================================================================
  // Slot segments
  // ==========================================================================

  candidate_t [LOG2_LMAX:0][GROUPS-1:0] level;
  candidate_t [   LMAX-1:0]             slot_best;

  always_comb begin
    level = '0;
    for (int g = 0; g < GROUPS; g++) begin
      level[0][g] = group_q[g];
    end
    for (int d = 1; d <= LOG2_LMAX; d++) begin
      for (int i = 0; i < (GROUPS >> d); i++) begin
        level[d][i] = pick(level[d-1][2*i], level[d-1][2*i+1], GROUP_LOG2 + d - 1);
      end
    end
    slot_best = '0;
    for (int l = 0; l <= LOG2_LMAX; l++) begin
      if (l_log2_i == L_LOG2_W'(l)) begin
        for (int s = 0; s < (1 << l); s++) begin
          slot_best[s] = level[LOG2_LMAX-l][s];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= '0;
    end else if (clear_i) begin
      result_valid_q <= '0;
    end else if (segment_q) begin
      for (int s = 0; s < LMAX; s++) begin
        result_valid_q[s] <= slot_best[s].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (segment_q) begin
      for (int s = 0; s < LMAX; s++) begin
        result_lane_q[s] <= slot_best[s].lane;
      end
    end
  end

  // ==========================================================================
  // First position and queue
  // ==========================================================================

  logic [   LMAX-1:0][LANE_IDX_W-1:0]                 slot_index;
  logic                                               first_valid_q;
  logic [   LMAX-1:0][LANE_IDX_W-1:0]                 first_index_q;
  logic [   LMAX-1:0][     MAG_W-1:0]                 first_mag_q;
  logic [  DEPTH-1:0][      LMAX-1:0][LANE_IDX_W-1:0] queue_index_q;
  logic [  DEPTH-1:0][      LMAX-1:0][     MAG_W-1:0] queue_mag_q;
  logic                                               push;
  logic [QUEUE_W-1:0]                                 push_at;

  always_comb begin
    for (int s = 0; s < LMAX; s++) begin
      slot_index[s] = slot_best[s].lane - lane_lo_q;
    end
  end

  assign push    = segment_q && to_queue;
  assign push_at = queue_count_q - QUEUE_W'(pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q <= 1'b0;
      queue_count_q <= '0;
    end else if (clear_i) begin
      first_valid_q <= 1'b0;
      queue_count_q <= '0;
    end else begin
      if (segment_q && done_q == '0) begin
        first_valid_q <= 1'b1;
      end
      queue_count_q <= queue_count_q - QUEUE_W'(pop_i) + QUEUE_W'(push);
    end
  end

  always_ff @(posedge clk_i) begin
    if (segment_q && done_q == '0) begin
      for (int s = 0; s < LMAX; s++) begin
        first_index_q[s] <= slot_index[s];
        first_mag_q[s]   <= slot_best[s].mag;
      end
    end
    if (pop_i) begin
      for (int e = 0; e + 1 < DEPTH; e++) begin
        queue_index_q[e] <= queue_index_q[e+1];
        queue_mag_q[e]   <= queue_mag_q[e+1];
      end
    end
    if (push) begin
      for (int s = 0; s < LMAX; s++) begin
        queue_index_q[push_at][s] <= slot_index[s];
        queue_mag_q[push_at][s]   <= slot_best[s].mag;
      end
    end
  end

  assign first_valid_o = first_valid_q;
  assign first_index_o = first_index_q;
  assign first_mag_o   = first_mag_q;
  assign queue_count_o = queue_count_q;
  assign head_index_o  = queue_index_q[0];
  assign head_mag_o    = queue_mag_q[0];
  assign next_mag_o    = queue_mag_q[1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ELAB_ASSERT(g_elab_depth, DEPTH == 2, "the queue holds the split in flight and the next")

  `CFY_ASSERT_NEVER(a_pop_empty, pop_i && queue_count_q == '0)
  `CFY_ASSERT_NEVER(a_push_full, push && !pop_i && queue_count_q == QUEUE_W'(DEPTH))
  `CFY_ASSERT_NEVER(a_load_running, load_i && !clear_i && (armed_q || segment_q))
  `CFY_ASSERT(a_load_count, load_i && !clear_i |-> load_count_i == count_i)
  `CFY_ASSERT(a_found_valid, segment_q |-> slot_best[0].valid)
  `CFY_ASSERT_KNOWN(a_known_ctrl, {load_i, pop_i, group_step, first_step, segment_q, queue_count_q})

`ifdef CFY_ASSERT_ENABLED
  // Per slot, every position found lies in the loaded chunk, so its index is
  // below the node size, and comes strictly after the one before it in the
  // order of (magnitude, element)
  logic [LANES-1:0]                 loaded_mask_q;
  logic [ LMAX-1:0]                 order_valid_q;
  logic [ LMAX-1:0][     MAG_W-1:0] order_mag_q;
  logic [ LMAX-1:0][LANE_IDX_W-1:0] order_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_valid_q <= '0;
    end else if (clear_i) begin
      order_valid_q <= '0;
    end else if (segment_q) begin
      for (int s = 0; s < LMAX; s++) begin
        order_valid_q[s] <= slot_best[s].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      loaded_mask_q <= load_mask_i;
    end
    if (segment_q) begin
      for (int s = 0; s < LMAX; s++) begin
        order_mag_q[s]   <= slot_best[s].mag;
        order_index_q[s] <= slot_index[s];
      end
    end
  end

  for (genvar s = 0; s < LMAX; s++) begin : g_chk_slot
    logic                  in_list;
    logic [LANE_IDX_W-1:0] chunk_lane;
    logic                  in_chunk;
    logic                  after_last;

    assign in_list = (32'(s) >> l_log2_i) == 0;
    assign chunk_lane = LANE_IDX_W'((32'(s) << (LANE_IDX_W - 32'(l_log2_i)))
                                    + 32'(slot_best[s].lane));
    assign in_chunk = loaded_mask_q[chunk_lane];
    assign after_last = (slot_best[s].mag > order_mag_q[s])
                        || (slot_best[s].mag == order_mag_q[s] && slot_index[s] > order_index_q[s]);

    `CFY_ASSERT(a_found_slot, segment_q && in_list |-> slot_best[s].valid)
    `CFY_ASSERT(a_found_in_chunk, segment_q && in_list |-> in_chunk)
    `CFY_ASSERT(a_found_order, segment_q && in_list && order_valid_q[s] |-> after_last)
  end
`endif

endmodule
