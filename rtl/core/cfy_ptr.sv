// ============================================================================
// cfy_ptr.sv : slot table and per-level read pointers
// ============================================================================

`include "cfy_assert.svh"

// A decision is applied in the cycle after its surv_valid_i, and the slot
// table and read pointers show it from the cycle after that.
module cfy_ptr
  import cfy_pkg::*;
#(
    parameter int unsigned SLOTS       = LMAX,
    parameter int unsigned LEVEL_COUNT = LEVELS
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 cand_start_i,
    input  logic                                                 surv_valid_i,
    input  survivor_t [  SLOTS-1:0]                              surv_i,
    input  logic                                                 surv_all_frozen_i,
    input  logic                                                 level_written_i,
    input  logic      [LEVEL_W-1:0]                              level_written_level_i,
    output logic      [  SLOTS-1:0][     SLOT_W-1:0]             slot_of_pos_o,
    output logic      [  SLOTS-1:0][     SLOT_W-1:0]             pos_of_slot_o,
    output logic      [  SLOTS-1:0][LEVEL_COUNT-1:0][SLOT_W-1:0] rd_ptr_o,
    output logic                                                 apply_valid_o,
    output logic      [  SLOTS-1:0][     SLOT_W-1:0]             apply_source_o,
    output logic      [  SLOTS-1:0][      HYP_W-1:0]             apply_hyp_o,
    output logic      [  SLOTS-1:0]                              apply_active_o
);

  localparam int unsigned TREE = 1 << $clog2(SLOTS);

  `CFY_ELAB_ASSERT(g_slots_chk, SLOTS >= 2 && SLOTS <= LMAX, "cfy_ptr: SLOTS must lie in 2 to LMAX")

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [TREE:0] count_t;

  // One-hot count of the set bits below position n, added up as a tree so
  // that no carry ripples through the positions
  function automatic count_t count_below(input logic [SLOTS-1:0] bits, input int unsigned n);
    logic   [TREE-1:0] below;
    count_t            part  [TREE];
    below = TREE'(bits) & TREE'((64'd1 << n) - 64'd1);
    for (int b = 0; b < TREE; b++) begin
      part[b] = below[b] ? count_t'(2) : count_t'(1);
    end
    for (int w = 1; w < TREE; w = w * 2) begin
      for (int g = 0; g + w < TREE; g = g + 2 * w) begin
        count_t sum;
        sum = '0;
        for (int a = 0; a <= w; a++) begin
          for (int c = 0; c <= w; c++) begin
            sum[a+c] = sum[a+c] | (part[g][a] & part[g+w][c]);
          end
        end
        part[g] = sum;
      end
    end
    return part[0];
  endfunction

  // ==========================================================================
  // Survivor classification, by position
  // ==========================================================================

  // Every new position takes the slot of exactly one old position. The first
  // survivor of a source keeps the source's slot, and the other new positions
  // take the slots of the dropped old positions, both in ascending order. The
  // pairing is kept one-hot, so that every owner field is one AND-OR level
  // behind the match, with no priority chain over positions.
  logic  [SLOTS-1:0]            surv_active;
  slot_t [SLOTS-1:0]            surv_source;
  logic  [SLOTS-1:0][SLOTS-1:0] source_hot;
  logic  [SLOTS-1:0][SLOTS-1:0] keep_hot;
  logic  [SLOTS-1:0][SLOTS-1:0] take_hot;
  logic  [SLOTS-1:0][SLOTS-1:0] owner_hot;
  logic  [SLOTS-1:0]            keeper;
  logic  [SLOTS-1:0]            is_source;
  count_t [SLOTS-1:0]           taker_rank;
  count_t [SLOTS-1:0]           dropped_rank;
  slot_t [SLOTS-1:0]            take_pos;
  slot_t [SLOTS-1:0]            owner_pos;

  // source_hot[i][p]: new position i descends from old position p
  always_comb begin
    logic [SLOTS-1:0] seen;
    seen = '0;
    for (int i = 0; i < SLOTS; i++) begin
      surv_active[i] = surv_i[i].active;
      surv_source[i] = surv_i[i].source;
      for (int p = 0; p < SLOTS; p++) begin
        source_hot[i][p] = surv_active[i] && surv_source[i] == slot_t'(p);
      end
      keep_hot[i]    = source_hot[i] & ~seen;
      keeper[i]      = |keep_hot[i];
      seen           = seen | source_hot[i];
    end
    is_source = seen;
  end

  // Ranks among the takers and among the dropped old positions, one-hot
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      taker_rank[i]   = count_below(~keeper, i);
      dropped_rank[i] = count_below(~is_source, i);
    end
  end

  // owner_hot[p][i]: new position i takes the slot of old position p
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      for (int p = 0; p < SLOTS; p++) begin
        take_hot[i][p]  = !keeper[i] && !is_source[p] && (taker_rank[i] & dropped_rank[p]) != '0;
        owner_hot[p][i] = keep_hot[i][p] || take_hot[i][p];
      end
    end

    for (int i = 0; i < SLOTS; i++) begin
      take_pos[i] = '0;
      for (int p = 0; p < SLOTS; p++) begin
        take_pos[i] = take_pos[i] | ({SLOT_W{owner_hot[p][i]}} & slot_t'(p));
      end
    end

    for (int p = 0; p < SLOTS; p++) begin
      owner_pos[p] = '0;
      for (int i = 0; i < SLOTS; i++) begin
        owner_pos[p] = owner_pos[p] | ({SLOT_W{owner_hot[p][i]}} & slot_t'(i));
      end
    end
  end

  // ==========================================================================
  // Decision register
  // ==========================================================================

  // owner_pos[p] is the new position that takes the slot of old position p.
  // A source's slot goes to its keeper, which is active, comes from p and
  // does not fork. A dropped slot goes to a taker, which forks when active.
  logic                         apply_q;
  slot_t [SLOTS-1:0]            take_pos_q;
  slot_t [SLOTS-1:0]            owner_pos_q;
  logic  [SLOTS-1:0]            owner_fork_q;
  logic  [SLOTS-1:0]            owner_active_q;
  slot_t [SLOTS-1:0]            owner_source_q;
  logic  [SLOTS-1:0][HYP_W-1:0] owner_hyp_q;
  logic  [SLOTS-1:0]            owner_fork;
  slot_t [SLOTS-1:0]            owner_source;
  logic  [SLOTS-1:0][HYP_W-1:0] owner_hyp;

  always_comb begin
    for (int p = 0; p < SLOTS; p++) begin
      owner_fork[p]   = 1'b0;
      owner_source[p] = is_source[p] ? slot_t'(p) : '0;
      owner_hyp[p]    = '0;
      for (int i = 0; i < SLOTS; i++) begin
        owner_fork[p]   = owner_fork[p] | (take_hot[i][p] & surv_active[i]);
        owner_source[p] = owner_source[p] | ({SLOT_W{take_hot[i][p]}} & surv_source[i]);
        owner_hyp[p]    = owner_hyp[p] | ({HYP_W{owner_hot[p][i]}} & surv_i[i].hyp);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_q <= 1'b0;
    end else begin
      apply_q <= surv_valid_i && !surv_all_frozen_i && !cand_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (surv_valid_i && !surv_all_frozen_i) begin
      take_pos_q     <= take_pos;
      owner_pos_q    <= owner_pos;
      owner_fork_q   <= owner_fork;
      owner_active_q <= is_source | owner_fork;
      owner_source_q <= owner_source;
      owner_hyp_q    <= owner_hyp;
    end
  end

  // ==========================================================================
  // Slot table
  // ==========================================================================

  slot_t [SLOTS-1:0]            slot_of_pos_q;
  slot_t [SLOTS-1:0]            slot_of_pos_d;
  slot_t [SLOTS-1:0]            pos_of_slot_q;
  slot_t [SLOTS-1:0]            pos_of_slot_d;
  logic  [SLOTS-1:0][SLOTS-1:0] pos_hot_q;
  logic  [SLOTS-1:0][SLOTS-1:0] pos_hot_d;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      pos_of_slot_d[s] = owner_pos_q[pos_of_slot_q[s]];
      for (int i = 0; i < SLOTS; i++) pos_hot_d[s][i] = (pos_of_slot_d[s] == slot_t'(i));
    end
    for (int i = 0; i < SLOTS; i++) begin
      slot_of_pos_d[i] = slot_of_pos_q[take_pos_q[i]];
    end
  end

  // ==========================================================================
  // Decision by slot
  // ==========================================================================

  // The decision is formed by position first, where the registered owner
  // fields select, and then taken to each slot through a one-hot copy of
  // pos_of_slot_q. That copy loads only these AND-OR selects, so the
  // decision outputs do not wait for the buffer tree of the slot table.
  slot_t [SLOTS-1:0]            source_slot_of_pos;
  slot_t [SLOTS-1:0]            source_slot;
  slot_t [SLOTS-1:0]            copy_from;
  logic  [SLOTS-1:0]            fork_slot;
  logic  [SLOTS-1:0][HYP_W-1:0] slot_hyp;
  logic  [SLOTS-1:0]            slot_active;

  always_comb begin
    for (int p = 0; p < SLOTS; p++) begin
      source_slot_of_pos[p] = slot_of_pos_q[owner_source_q[p]];
    end
    for (int s = 0; s < SLOTS; s++) begin
      fork_slot[s]   = 1'b0;
      source_slot[s] = '0;
      slot_hyp[s]    = '0;
      slot_active[s] = 1'b0;
      for (int p = 0; p < SLOTS; p++) begin
        fork_slot[s]   = fork_slot[s] | (pos_hot_q[s][p] & owner_fork_q[p]);
        source_slot[s] = source_slot[s] | ({SLOT_W{pos_hot_q[s][p]}} & source_slot_of_pos[p]);
        slot_hyp[s]    = slot_hyp[s] | ({HYP_W{pos_hot_q[s][p]}} & owner_hyp_q[p]);
        slot_active[s] = slot_active[s] | (pos_hot_q[s][p] & owner_active_q[p]);
      end
      copy_from[s] = fork_slot[s] ? source_slot[s] : slot_t'(s);
    end
  end

  assign apply_valid_o  = apply_q;
  assign apply_source_o = copy_from;
  assign apply_hyp_o    = slot_hyp;
  assign apply_active_o = slot_active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_of_pos_q[s] <= slot_t'(s);
        pos_of_slot_q[s] <= slot_t'(s);
        pos_hot_q[s]     <= SLOTS'(1) << s;
      end
    end else if (cand_start_i) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_of_pos_q[s] <= slot_t'(s);
        pos_of_slot_q[s] <= slot_t'(s);
        pos_hot_q[s]     <= SLOTS'(1) << s;
      end
    end else if (apply_q) begin
      slot_of_pos_q <= slot_of_pos_d;
      pos_of_slot_q <= pos_of_slot_d;
      pos_hot_q     <= pos_hot_d;
    end
  end

  assign slot_of_pos_o = slot_of_pos_q;
  assign pos_of_slot_o = pos_of_slot_q;

  // ==========================================================================
  // Read pointers
  // ==========================================================================

  // A level write in the cycle that applies a decision is ordered after the
  // fork, so the written level points every slot at itself.
  slot_t [SLOTS-1:0][LEVEL_COUNT-1:0] rd_ptr_q;
  slot_t [SLOTS-1:0][LEVEL_COUNT-1:0] rd_ptr_d;

  always_comb begin
    slot_t [SLOTS-1:0] column;
    for (int l = 0; l < LEVEL_COUNT; l++) begin
      for (int s = 0; s < SLOTS; s++) column[s] = rd_ptr_q[s][l];
      for (int s = 0; s < SLOTS; s++) begin
        rd_ptr_d[s][l] = rd_ptr_q[s][l];
        if (apply_q && fork_slot[s]) rd_ptr_d[s][l] = column[copy_from[s]];
        if (level_written_i && 32'(level_written_level_i) == l) rd_ptr_d[s][l] = slot_t'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SLOTS; s++) begin
        for (int l = 0; l < LEVEL_COUNT; l++) rd_ptr_q[s][l] <= slot_t'(s);
      end
    end else if (cand_start_i) begin
      for (int s = 0; s < SLOTS; s++) begin
        for (int l = 0; l < LEVEL_COUNT; l++) rd_ptr_q[s][l] <= slot_t'(s);
      end
    end else begin
      rd_ptr_q <= rd_ptr_d;
    end
  end

  assign rd_ptr_o = rd_ptr_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifdef CFY_ASSERT_ENABLED
  logic [SLOTS-1:0] slot_seen;
  logic             table_inverse;
  logic             pointers_in_range;
  logic             sources_valid;
  logic             pos_hot_equal;

  always_comb begin
    slot_seen         = '0;
    table_inverse     = 1'b1;
    pointers_in_range = 1'b1;
    sources_valid     = 1'b1;
    pos_hot_equal     = 1'b1;
    for (int p = 0; p < SLOTS; p++) begin
      if (32'(slot_of_pos_q[p]) < SLOTS) slot_seen[slot_of_pos_q[p]] = 1'b1;
      if (32'(slot_of_pos_q[p]) >= SLOTS || pos_of_slot_q[slot_of_pos_q[p]] != slot_t'(p)) begin
        table_inverse = 1'b0;
      end
      for (int l = 0; l < LEVEL_COUNT; l++) begin
        if (32'(rd_ptr_q[p][l]) >= SLOTS) pointers_in_range = 1'b0;
      end
      if (surv_i[p].active && 32'(surv_i[p].source) >= SLOTS) sources_valid = 1'b0;
      if (pos_hot_q[p] != SLOTS'(1) << pos_of_slot_q[p]) pos_hot_equal = 1'b0;
    end
  end
`endif

  `CFY_ASSERT(a_slot_table_permutation, &slot_seen)
  `CFY_ASSERT(a_slot_table_inverse, table_inverse)
  `CFY_ASSERT(a_rd_ptr_in_range, pointers_in_range)
  `CFY_ASSERT(a_pos_hot_equal, pos_hot_equal)
  `CFY_ASSERT(a_surv_source_in_range, surv_valid_i |-> sources_valid)
  `CFY_ASSERT(a_surv_first_active, surv_valid_i |-> surv_i[0].active)
  `CFY_ASSERT_KNOWN(a_ctrl_known, {cand_start_i, surv_valid_i, level_written_i})

  for (genvar p = 0; p < SLOTS; p++) begin : g_chk_owner
    `CFY_ASSERT(a_owner_one_hot, surv_valid_i && !surv_all_frozen_i |-> $onehot(owner_hot[p]))
    `CFY_ASSERT(a_take_one_hot,
                surv_valid_i && !surv_all_frozen_i |-> $onehot(keep_hot[p] | take_hot[p]))
  end

endmodule
