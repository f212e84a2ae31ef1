// ============================================================================
// cfy_seq_sched.sv : stage scheduler of the symbol and node loop
// ============================================================================

`include "cfy_assert.svh"

module cfy_seq_sched
  import cfy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // control from the job sequencer
    input  logic                cand_start_i,
    input  logic                run_i,
    input  logic                stop_i,
    input  logic                early_term_i,
    input  logic [N_LOG2_W-1:0] n_log2_i,
    input  logic [L_LOG2_W-1:0] l_log2_i,
    input  logic [M_LOG2_W-1:0] m_log2_i,
    output logic                leaf_issue_o,
    output logic                done_o,

    // symbol and partial-sum look-ups
    output logic                      sym_req_valid_o,
    output logic        [  SYM_W-1:0] sym_req_symbol_o,
    input  logic        [   MMAX-1:0] sym_frozen_i,
    input  logic                      sym_all_frozen_i,
    input  logic        [ LEVELS-1:0] sym_node_fast_i,
    input  node_class_e [ LEVELS-1:0] sym_node_class_i,
    output logic                      psum_req_valid_o,
    output logic        [LEVEL_W-1:0] psum_req_level_o,
    output logic        [  POS_W-1:0] psum_req_base_o,
    output logic                      psum_l1_req_valid_o,
    output logic        [  POS_W-1:0] psum_l1_lo_base_o,
    output logic        [  POS_W-1:0] psum_l1_hi_base_o,

    // read pointers and frozen decisions
    output logic               level_written_o,
    output logic [LEVEL_W-1:0] level_written_level_o,
    output logic               frozen_valid_o,
    output logic [  SYM_W-1:0] frozen_symbol_o,

    // survivors
    input logic                  surv_valid_i,
    input logic      [SYM_W-1:0] surv_symbol_i,
    input logic                  surv_all_frozen_i,
    input logic                  surv_last_i,
    input survivor_t [ LMAX-1:0] surv_i,

    // op issue to cfy_lmem and cfy_mpu
    output logic                        op_valid_o,
    output logic                        op_func_o,
    output logic                        op_leaf_o,
    output sym_info_t                   op_info_o,
    output logic                        op_group_en_o,
    output logic      [ L1_GROUP_W-1:0] op_group_o,
    output logic                        op_l1_o,
    output logic                        op_l1_right_o,
    output logic                        op_l1_hi16_o,
    output logic      [   L1_ROW_W-1:0] op_l1_lo_row_o,
    output logic      [   L1_ROW_W-1:0] op_l1_hi_row_o,
    output logic      [    LEVEL_W-1:0] op_rd_level_o,
    output logic      [   LL_ROW_W-1:0] op_rd_lo_row_o,
    output logic      [   LL_ROW_W-1:0] op_rd_hi_row_o,
    output logic                        op_fold_o,
    output logic      [LANE_LOG2_W-1:0] op_fold_log2_o,
    output logic                        op_wr_o,
    output logic                        op_wr_bank_o,
    output logic      [   LL_ROW_W-1:0] op_wr_row_o,
    output logic                        op_pre_o,
    output logic                        op_pass_o,

    // look-ahead select of the g after a decided symbol
    output logic                        sel_valid_o,
    output logic                        sel_wr_o,
    output logic                        sel_wr_bank_o,
    output logic      [   LL_ROW_W-1:0] sel_wr_row_o,
    output logic                        sel_leaf_o,
    output sym_info_t                   sel_info_o,
    output logic      [LANE_LOG2_W-1:0] sel_size_log2_o,

    // fast nodes
    output logic                          node_start_o,
    output node_class_e                   node_kind_o,
    output logic        [    LEVEL_W-1:0] node_level_o,
    output logic        [NODE_SIZE_W-1:0] node_size_log2_o,
    output logic        [      POS_W-1:0] node_base_o,
    output logic                          node_last_o,
    output logic                          cap_valid_o,
    output logic                          cap_last_o,
    output logic        [      POS_W-1:0] cap_elem_o,
    output logic        [ LANE_IDX_W-1:0] cap_lane_lo_o,
    output logic        [LANE_LOG2_W-1:0] cap_width_log2_o,
    input  logic                          node_done_i,
    input  logic                          node_psum_done_i,
    input  logic                          node_busy_i,
    input  logic                          node_end_i,
    output logic                          node_open_o
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int unsigned CHUNK_W = LL_ROW_W;
  localparam int unsigned L1_ROW_LOG2 = L1_LANE_LOG2;
  localparam int unsigned SINGLE_ROWS = LL_SINGLE_ROWS;
  localparam int unsigned CAP_STAGES = 3;

  // The update of a short-path rate-0 node reaches cfy_lpn seven cycles
  // after its last op, and the costs of a leaf op three cycles after its
  // issue, four at M = 4. Leaf ops wait so that the costs come after it,
  // or with it for a decided symbol of two or four bits, whose ranks are
  // placed with the updated PMs.
  localparam int unsigned ZERO_HOLD = 4;
  localparam int unsigned ZERO_HOLD_W = $clog2(ZERO_HOLD + 1);
  // Short-path nodes end at least two cycles apart and stay open for eight
  localparam int unsigned ZERO_OPEN_W = 3;

  typedef enum logic [2:0] {
    SCH_LOOKUP,
    SCH_LOAD,
    SCH_ISSUE,
    SCH_WAIT,
    SCH_PRE,
    SCH_AHEAD,
    SCH_NODE,
    SCH_DONE
  } sched_state_e;

  // ==========================================================================
  // Geometry of the current candidate
  // ==========================================================================

  logic [    LEVEL_W-1:0] n_level;
  logic [LANE_LOG2_W-1:0] lane_log2;
  logic [    LEVEL_W-1:0] leaf_level;
  logic [        SYM_W:0] sym_count;
  logic [      POS_W-1:0] quarter;

  assign n_level    = LEVEL_W'(n_log2_i);
  assign lane_log2  = LANE_LOG2_W'(LANE_IDX_W) - LANE_LOG2_W'(l_log2_i);
  assign leaf_level = n_level - LEVEL_W'(m_log2_i);
  assign sym_count  = (SYM_W + 1)'(1) << leaf_level;
  assign quarter    = POS_W'(1) << (n_level - LEVEL_W'(2));

  // ==========================================================================
  // Scheduler state
  // ==========================================================================

  sched_state_e                   sched_q;
  sched_state_e                   sched_d;
  logic         [      SYM_W-1:0] sym_q;
  logic         [      SYM_W-1:0] sym_d;
  logic         [    LEVEL_W-1:0] level_q;
  logic         [    LEVEL_W-1:0] level_d;
  logic         [    CHUNK_W-1:0] chunk_q;
  logic         [    CHUNK_W-1:0] chunk_d;
  logic                           g_op_q;
  logic                           g_op_d;
  logic                           first_cycle_q;
  logic                           first_cycle_d;
  logic         [       MMAX-1:0] current_frozen_q;
  logic         [       MMAX-1:0] current_frozen_d;
  logic                           current_all_q;
  logic                           current_all_d;
  logic         [       MMAX-1:0] next_frozen_q;
  logic                           next_all_q;
  logic                           next_fresh_q;
  logic         [       MMAX-1:0] next_frozen;
  logic                           next_all;
  logic                           next_single;

  // Fast node of the current symbol, and of the next one as looked up
  logic                           fast_q;
  logic                           fast_d;
  logic         [    LEVEL_W-1:0] fast_level_q;
  logic         [    LEVEL_W-1:0] fast_level_d;
  node_class_e                    fast_class_q;
  node_class_e                    fast_class_d;
  logic                           pass_q;
  logic                           pass_d;
  logic         [      SYM_W-1:0] span_q;
  logic         [      SYM_W-1:0] span_d;
  logic         [     LEVELS-1:0] next_fast_bits_q;
  node_class_e  [     LEVELS-1:0] next_fast_classes_q;
  logic         [     LEVELS-1:0] next_fast_bits;
  node_class_e  [     LEVELS-1:0] next_fast_classes;
  logic                           next_fast;
  logic         [    LEVEL_W-1:0] next_fast_level;
  node_class_e                    next_fast_class;
  logic         [      SYM_W-1:0] next_span;

  // g computed ahead of the decision
  logic                           ahead_state;
  logic                           ahead_leaf_q;
  logic                           pre_early_q;
  logic         [    LEVEL_W-1:0] ahead_level_q;
  logic                           ahead_wr_bank_q;
  logic         [   LL_ROW_W-1:0] ahead_wr_row_q;
  logic         [LANE_LOG2_W-1:0] ahead_size_log2_q;

  assign next_frozen       = next_fresh_q ? sym_frozen_i : next_frozen_q;
  assign next_all          = next_fresh_q ? sym_all_frozen_i : next_all_q;
  assign next_fast_bits    = next_fresh_q ? sym_node_fast_i : next_fast_bits_q;
  assign next_fast_classes = next_fresh_q ? sym_node_class_i : next_fast_classes_q;

  // The walk of the next symbol stops at its shallowest fast node. The
  // look-up sets only the levels of nodes that start at the symbol.
  always_comb begin
    next_fast       = 1'b0;
    next_fast_level = '0;
    next_fast_class = NODE_MIXED;
    for (int l = LEVELS - 1; l >= 1; l--) begin
      if (next_fast_bits[l]) begin
        next_fast       = 1'b1;
        next_fast_level = LEVEL_W'(l);
        next_fast_class = next_fast_classes[l];
      end
    end
  end

  assign next_span = next_fast ? SYM_W'(SYM_W'(1) << (leaf_level - next_fast_level)) : SYM_W'(1);

  // ==========================================================================
  // Current op
  // ==========================================================================

  logic [LEVEL_W-1:0] size_log2;
  logic [LEVEL_W-1:0] chunk_log2;
  logic [LEVEL_W-1:0] count_log2;
  logic               last_chunk;
  logic               is_leaf;
  logic               is_l1;
  logic               l1_right;
  logic [  POS_W-1:0] element;
  logic [  POS_W-1:0] row_base;
  logic [  POS_W-1:0] row_index;
  logic [  POS_W-1:0] row_mask;
  logic               last_symbol;

  logic               fast_here;
  logic               zero_here;

  // A pass op reads the level-1 store for a node of level 1
  assign size_log2 = pass_q ? n_level - LEVEL_W'(1) : n_level - level_q;
  assign fast_here = fast_q && (pass_q || level_q == fast_level_q);
  assign chunk_log2  = (level_q == LEVEL_W'(2) && lane_log2 > LANE_LOG2_W'(L1_ROW_LOG2)) ?
                       LEVEL_W'(L1_ROW_LOG2) : LEVEL_W'(lane_log2);
  assign count_log2 = (size_log2 > chunk_log2) ? size_log2 - chunk_log2 : '0;
  assign last_chunk = (32'(chunk_q) == (32'd1 << count_log2) - 32'd1);
  assign is_leaf = (level_q == leaf_level);
  assign is_l1 = (level_q == LEVEL_W'(2));
  assign l1_right = sym_q[$clog2(SYM_W)'(leaf_level-LEVEL_W'(1))];
  assign element = POS_W'(chunk_q) << chunk_log2;
  assign row_base = (element >> lane_log2) << lane_log2;
  assign row_index = element >> lane_log2;
  assign row_mask = (POS_W'(1) << lane_log2) - POS_W'(1);
  assign last_symbol = ((SYM_W + 1)'(sym_q) + (SYM_W + 1)'(span_q) == sym_count);

  // A rate-0 node that does not end the codeword takes the short path. The
  // walk goes on after its last op, and its partial sums are those of an
  // all-frozen symbol at its first symbol. Its ops write no LL row, because
  // nothing reads its level before the next g writes it, and that g may be
  // the very next op on the same row.
  assign zero_here = fast_here && (fast_class_q == NODE_RATE0) && !last_symbol;

  // Start of the next symbol, the first after a node: g at the common
  // ancestor, then f to the leaf or to its fast node
  logic [  SYM_W-1:0] sym_next;
  logic [LEVEL_W-1:0] trail;
  logic [LEVEL_W-1:0] start_level;

  assign sym_next = sym_q + span_q;

  always_comb begin
    trail = '0;
    for (int b = SYM_W - 1; b >= 0; b--) begin
      if (sym_next[b]) begin
        trail = LEVEL_W'(b);
      end
    end
  end

  assign start_level = leaf_level - trail;

  // The g after a decided symbol is computed ahead for both partial sums
  // when it is one chunk wide and reads an LL level. A multi-op all-frozen
  // symbol is excluded, because its partial sums must reach the next
  // symbol's look-up after the decision and before its first op. So is a g
  // that computes a fast node, whose capture needs the op itself.
  logic [LEVEL_W-1:0] start_size_log2;
  logic               ahead_ok;

  assign start_size_log2 = n_level - start_level;
  // No node shallower than the g starts at the next symbol, so the g
  // computes a fast node exactly when the look-up sets the g's own level.
  // The bit is selected by registered state, away from the priority encoder.
  logic start_fast;

  assign start_fast = next_fast_bits[start_level[$clog2(LEVELS)-1:0]];
  assign ahead_ok = !current_all_q && !last_symbol && (start_level >= LEVEL_W'(3)) &&
                    (start_size_log2 <= LEVEL_W'(lane_log2)) && (!next_all || next_single) &&
                    !start_fast;

  // ==========================================================================
  // LL read row, one cycle ahead
  // ==========================================================================

  // The read row is registered for the op that issues next, so that the
  // bank address and the forwarding compare start from a flop. Each
  // candidate row below depends on registered state only.
  function automatic logic [LL_ROW_W-1:0] read_row(input logic [LEVEL_W-1:0] level,
                                                   input logic [CHUNK_W-1:0] chunk);
    logic [LEVEL_W-1:0] node_log2;
    logic [LEVEL_W-1:0] rows_log2;
    read_row  = LL_ROW_W'(SINGLE_ROWS) + LL_ROW_W'(level) - LL_ROW_W'(3);
    node_log2 = n_level - level;
    rows_log2 = node_log2 - LEVEL_W'(lane_log2);
    if (level != LEVEL_W'(2) && node_log2 >= LEVEL_W'(lane_log2) && rows_log2 != '0) begin
      read_row = LL_ROW_W'(LL_ROW_W'(1) << rows_log2) + LL_ROW_W'(chunk);
    end
  endfunction

  logic [ LEVEL_W-1:0] start_level_clamped;
  logic [LL_ROW_W-1:0] row_next_chunk;
  logic [LL_ROW_W-1:0] row_next_level;
  logic [LL_ROW_W-1:0] row_start;
  logic [LL_ROW_W-1:0] row_first;
  logic [LL_ROW_W-1:0] rd_row_q;
  logic [LL_ROW_W-1:0] rd_row_d;

  assign start_level_clamped = (start_level < LEVEL_W'(2)) ? LEVEL_W'(2) : start_level;
  assign row_next_chunk      = read_row(level_q, chunk_q + CHUNK_W'(1));
  assign row_next_level      = read_row(level_q + LEVEL_W'(1), '0);
  assign row_start           = read_row(start_level_clamped, '0);
  assign row_first           = read_row(LEVEL_W'(2), '0);

  // ==========================================================================
  // Issue
  // ==========================================================================

  logic                   issue_state;
  logic                   issue_slot;
  logic                   do_issue;
  logic                   load_next;
  logic                   load_ahead;
  logic                   surv_mine;
  logic                   surv_prev;
  logic                   pre_issue;
  logic                   sel_issue;
  logic                   issue_hold;
  logic                   node_finished;
  logic                   psum_wait_q;
  logic                   psum_bypass_q;
  logic                   bypass_done_q;
  logic                   node_done;
  logic                   node_done_q;
  logic                   zero_last;
  logic                   zero_load;
  logic                   zero_late_q;
  logic                   zero_op;
  logic                   zero_beside;
  logic                   frozen_op;
  logic [ZERO_HOLD_W-1:0] zero_hold_q;
  logic [ZERO_OPEN_W-1:0] zero_open_q;
  logic                   long_drain_q;

  // In SCH_PRE and SCH_AHEAD the state already holds the next symbol, and
  // the decision awaited is that of the symbol before
  assign surv_mine = surv_valid_i && (surv_symbol_i == sym_q);
  assign surv_prev = surv_valid_i && (surv_symbol_i == sym_q - SYM_W'(1));
  assign ahead_state = run_i && (sched_q == SCH_AHEAD) && surv_prev;
  assign issue_state = (run_i && (sched_q == SCH_ISSUE)) || ahead_state;
  assign issue_slot = issue_state && !stop_i;
  assign do_issue = issue_slot && !issue_hold;
  assign pre_issue = run_i && (sched_q == SCH_PRE) && (!first_cycle_q || pre_early_q) && !stop_i;
  assign sel_issue = ahead_state && !stop_i;
  assign leaf_issue_o = do_issue && is_leaf;
  assign done_o       = run_i && (((sched_q == SCH_DONE) && surv_valid_i && surv_last_i) ||
                                  ((sched_q == SCH_NODE) && node_finished && last_symbol &&
                                   !node_busy_i));

  // After a node, the first op waits until the node's partial sums can be
  // looked up. A node of the long path is captured beside the staging
  // register of the node before and holds its steps instead. Leaf ops wait
  // until the update of a short-path node is ahead of their costs.
  //
  // No survivors may come before cfy_path and cfy_crc have taken the staging
  // register. Those of a leaf op come at least four cycles after its issue,
  // and the first leaf op after a node issues with node_done at the
  // earliest, because the first op is never a leaf. The update of a
  // short-path node comes back eight cycles after its last op, which issues
  // one cycle before node_done at the earliest. Both units take the register
  // within four cycles of node_done, node_done included, unless it holds a
  // rate-1 or SPC node of 32 symbols or more (five rows of survivor entries)
  // or of 128 positions (eight CRC chunks), so leaf ops and short-path
  // nodes wait for the staging register only after such a node, from the
  // cycle before node_done.
  //
  // The node_done that follows a first op issued at the last survivors
  // belongs to the node before, which the walk has left already. The op may
  // have started the next node.
  assign node_done = node_done_i && !bypass_done_q;
  assign node_finished = node_done || node_done_q || zero_late_q;
  assign zero_beside = !current_all_q && (m_log2_i != '0);
  assign issue_hold    = (sched_q == SCH_ISSUE) &&
                         (((is_leaf || zero_here) && long_drain_q &&
                           (node_busy_i || psum_bypass_q)) ||
                          (psum_bypass_q && frozen_op) ||
                          (psum_wait_q && !node_done) ||
                          (is_leaf && zero_hold_q > ZERO_HOLD_W'(zero_beside)));

  // The walk goes on once the last survivors of a node have come, and its
  // first op issues in the next cycle, as after a decision. The staging
  // register is written in that cycle, and cfy_path writes the partial sums
  // in the first cycle of the staging register, where no decision can be
  // applied. The look-up of the first op selects its lanes in that cycle
  // and takes the node's codeword beside the write.
  logic main_end;

  assign main_end  = node_end_i && zero_open_q == '0 && sched_q == SCH_NODE && !last_symbol;

  // The walk goes on in the cycle after the last op of a short-path node,
  // unless that op issued with a look-ahead select, whose decision takes the
  // partial-sum update of the next cycle, or in the first cycle of the node,
  // before the look-up of the symbol after it has returned
  assign zero_last = issue_state && !issue_hold && last_chunk && zero_here;
  assign zero_load = zero_last && !ahead_state && !first_cycle_q;

  // Symbol look-ups run one symbol ahead. A one-op symbol has no spare
  // cycle, so its successor is looked up when the one-op symbol is loaded.
  logic single_now;
  logic lookup_load;

  assign next_single = sym_next[0];
  assign single_now = is_leaf && g_op_q;

  // Look-ups ignore stop_i, which arrives late in the cycle. A look-up has
  // no side effect, and a stopped candidate starts over at SCH_LOOKUP.
  assign lookup_load = (issue_state && !issue_hold && last_chunk && is_leaf && !last_symbol &&
                        (current_all_q || ahead_ok)) || zero_load ||
                       (run_i && (sched_q == SCH_WAIT) && surv_mine) ||
                       (run_i && (sched_q == SCH_NODE) && (node_finished || main_end) &&
                        !last_symbol);

  // The symbol of a look-up is chosen from registered state alone, so that
  // the look-up result of the cycle reaches only the valid. A look-up in the
  // first cycle of a symbol never meets a load, which issues the symbol's
  // leaf op in that cycle only for a one-op symbol, and SCH_AHEAD is never
  // the first cycle.
  logic sym_first;

  assign sym_first = run_i && (sched_q == SCH_ISSUE || sched_q == SCH_PRE) && first_cycle_q &&
                     !single_now;

  always_comb begin
    sym_req_valid_o  = 1'b0;
    sym_req_symbol_o = sym_first ? sym_next : sym_next + SYM_W'(1);
    if (run_i && sched_q == SCH_LOOKUP) begin
      sym_req_valid_o  = 1'b1;
      sym_req_symbol_o = '0;
    end else if (lookup_load && next_single) begin
      sym_req_valid_o = (32'(sym_next) + 32'd1 < 32'(sym_count));
    end else if (sym_first && !last_symbol) begin
      sym_req_valid_o = 1'b1;
    end
  end

  // Look-up bases are multiples of 16. At N = 32 the upper quarter starts at
  // element 8, so it is read from base 0 and cfy_lmem shifts it into place.
  logic [POS_W-1:0] psum_hi_base;

  assign psum_hi_base        = (size_log2 < LEVEL_W'(4) || pass_q) ? row_base : row_base + quarter;

  // Partial sums: the op's own level, and both level-1 halves in the same
  // cycle for an op below the right level-1 node
  assign psum_req_valid_o    = (do_issue && g_op_q && !ahead_state) || pre_issue;
  assign psum_req_level_o    = level_q;
  assign psum_req_base_o     = row_base;
  assign psum_l1_req_valid_o = do_issue && is_l1 && l1_right;
  assign psum_l1_lo_base_o   = row_base;
  assign psum_l1_hi_base_o   = psum_hi_base;

  // Op descriptor
  logic [LEVEL_W-1:0] parent_level;
  logic [LEVEL_W-1:0] write_rows_log2;
  logic               split_read;
  logic               split_write;
  logic [  POS_W-1:0] element_hi;

  assign parent_level    = level_q - LEVEL_W'(1);
  assign split_read      = (size_log2 >= LEVEL_W'(lane_log2));
  assign split_write     = (size_log2 > LEVEL_W'(lane_log2));
  assign write_rows_log2 = size_log2 - LEVEL_W'(lane_log2) - LEVEL_W'(1);
  assign element_hi      = element + quarter;

  always_comb begin
    op_valid_o = (do_issue && !(ahead_state && ahead_leaf_q)) || pre_issue;
    op_pre_o = (sched_q == SCH_PRE);
    op_pass_o = pass_q;
    op_func_o = g_op_q;
    op_leaf_o = is_leaf;
    op_info_o = '{
        node: 1'b0,
        node_end: 1'b0,
        symbol: sym_q,
        frozen: current_frozen_q,
        all_frozen: current_all_q,
        last: last_symbol
    };
    op_group_en_o = is_l1 && (lane_log2 > LANE_LOG2_W'(L1_ROW_LOG2));
    op_group_o = L1_GROUP_W'(chunk_q) &
                 L1_GROUP_W'((LANE_LOG2_W'(1) << (lane_log2 - LANE_LOG2_W'(L1_ROW_LOG2))) - LANE_LOG2_W'(1));
    op_l1_o = is_l1;
    op_l1_right_o = l1_right;
    op_l1_hi16_o = chunk_q[0];
    op_l1_lo_row_o = L1_ROW_W'(element >> L1_ROW_LOG2);
    op_l1_hi_row_o = pass_q ? op_l1_lo_row_o : L1_ROW_W'(element_hi >> L1_ROW_LOG2);
    op_rd_level_o = parent_level;
    op_rd_lo_row_o = rd_row_q;
    op_fold_o = 1'b0;
    op_fold_log2_o = LANE_LOG2_W'(size_log2);
    op_wr_o = !is_leaf && (sched_q != SCH_PRE) && !pass_q && !zero_here;
    op_wr_bank_o = 1'b0;
    op_wr_row_o = LL_ROW_W'(SINGLE_ROWS) + LL_ROW_W'(level_q) - LL_ROW_W'(2);

    // level-1 reads fold when the node is narrower than a store row
    if (is_l1) begin
      op_fold_o = (size_log2 < LEVEL_W'(L1_ROW_LOG2));
      if (op_fold_o) begin
        op_l1_lo_row_o = '0;
        op_l1_hi_row_o = '0;
      end
    end else if (!split_read) begin
      op_fold_o = 1'b1;
    end
    op_rd_hi_row_o = op_rd_lo_row_o;

    // Rows fill whole when the chunk is a slot wide, otherwise after the
    // last level-1 group of the row
    if (is_l1 && !last_chunk && ((element + (POS_W'(1) << chunk_log2)) & row_mask) != '0) begin
      op_wr_o = 1'b0;
    end
    if (split_write) begin
      op_wr_bank_o = 1'(row_index >> write_rows_log2);
      if (write_rows_log2 != '0) begin
        op_wr_row_o = LL_ROW_W'(LL_ROW_W'(1) << write_rows_log2)
                    + (LL_ROW_W'(row_index) & ((LL_ROW_W'(1) << write_rows_log2) - LL_ROW_W'(1)));
      end
    end
  end

  // Frozen decisions go out one cycle before the symbol's leaf op so that
  // the next symbol's look-ups already see them. A one-op symbol (odd index)
  // is announced with the previous leaf op or with the decision before it.
  logic next_single_frozen;
  logic frozen_now;
  logic frozen_early;
  logic frozen_ahead;
  logic frozen_zero;
  logic surv_next;

  assign surv_next = (sched_q == SCH_WAIT) && surv_mine;

  assign next_single_frozen = next_all && next_single && !last_symbol;
  // The partial sums of a node are written in the cycle after the first op
  // after it, where a frozen pulse of that op would land as well, so such
  // an op waits a cycle
  assign frozen_op          = current_all_q && last_chunk && !is_leaf && !fast_q &&
                              (level_q == leaf_level - LEVEL_W'(1));
  assign frozen_now = do_issue && frozen_op;
  assign frozen_early       = next_single_frozen && !stop_i && run_i &&
                              ((do_issue && is_leaf && current_all_q) || surv_next);
  assign frozen_ahead = sel_issue && ahead_leaf_q && current_all_q;
  assign frozen_zero = (zero_load && do_issue) ||
                       (run_i && !stop_i && sched_q == SCH_NODE && zero_late_q);
  assign frozen_valid_o = frozen_now || frozen_early || frozen_ahead || frozen_zero;

  // The symbol is chosen from registered state alone, as for the look-ups.
  // Only an early pulse names the next symbol, and it comes in SCH_WAIT or
  // with an all-frozen leaf op that is not itself a select.
  logic frozen_next;

  assign frozen_next = (sched_q == SCH_WAIT) ||
                       (is_leaf && current_all_q &&
                        (sched_q == SCH_ISSUE || (sched_q == SCH_AHEAD && !ahead_leaf_q)));
  assign frozen_symbol_o = frozen_next ? sym_next : sym_q;

  // Read pointers switch to the own slice from the operand cycle of the
  // level's last chunk. A look-ahead select shares its cycle with the op
  // after it, so its level waits for the first cycle without a write of
  // its own, at the latest the one after the leaf. Nothing reads that level
  // through the crossbar before then, and no decision comes between.
  logic               written_now;
  logic               written_pending;
  logic [LEVEL_W-1:0] written_pending_level;
  logic               written_pending_q;
  logic [LEVEL_W-1:0] written_pending_level_q;

  assign written_now = do_issue && last_chunk && !is_leaf && !pass_q && !zero_here;
  assign written_pending = written_pending_q || (sel_issue && !ahead_leaf_q);
  assign written_pending_level = written_pending_q ? written_pending_level_q : ahead_level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_written_o         <= 1'b0;
      level_written_level_o   <= '0;
      written_pending_q       <= 1'b0;
      written_pending_level_q <= '0;
    end else begin
      level_written_o         <= written_now || written_pending;
      level_written_level_o   <= written_now ? level_q : written_pending_level;
      written_pending_q       <= run_i && written_pending && written_now;
      written_pending_level_q <= written_pending_level;
    end
  end

  // ==========================================================================
  // Look-ahead op
  // ==========================================================================

  // The pre-decision op reads and computes like the g itself but writes
  // nothing. Its write row waits here for the select.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_leaf_q <= 1'b0;
    end else if (pre_issue) begin
      ahead_leaf_q <= is_leaf;
    end
  end

  // At L = 1 and M = 1 the survivors of a leaf computed ahead come three
  // cycles after its select, so the next pre-decision op issues in the first
  // cycle of SCH_PRE instead of the second. The decision before the select
  // reaches the read pointers and the partial sums in time for it.
  logic ahead_short;

  assign ahead_short = ahead_state && ahead_leaf_q && (l_log2_i == '0) && (m_log2_i == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_early_q <= 1'b0;
    end else if (!run_i) begin
      pre_early_q <= 1'b0;
    end else if (load_ahead || load_next) begin
      pre_early_q <= load_ahead && ahead_short;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pre_issue) begin
      ahead_level_q     <= level_q;
      ahead_wr_bank_q   <= op_wr_bank_o;
      ahead_wr_row_q    <= op_wr_row_o;
      ahead_size_log2_q <= LANE_LOG2_W'(size_log2);
    end
  end

  assign sel_valid_o     = sel_issue;
  assign sel_wr_o        = !ahead_leaf_q;
  assign sel_wr_bank_o   = ahead_wr_bank_q;
  assign sel_wr_row_o    = ahead_wr_row_q;
  assign sel_leaf_o      = ahead_leaf_q;
  assign sel_info_o      = op_info_o;
  assign sel_size_log2_o = ahead_size_log2_q;

  // ==========================================================================
  // Scheduler transitions
  // ==========================================================================

  always_comb begin
    sched_d          = sched_q;
    sym_d            = sym_q;
    level_d          = level_q;
    chunk_d          = chunk_q;
    g_op_d           = g_op_q;
    first_cycle_d    = first_cycle_q;
    current_frozen_d = current_frozen_q;
    current_all_d    = current_all_q;
    rd_row_d         = rd_row_q;
    fast_d           = fast_q;
    fast_level_d     = fast_level_q;
    fast_class_d     = fast_class_q;
    pass_d           = pass_q;
    span_d           = span_q;
    load_next        = 1'b0;
    load_ahead       = 1'b0;

    if (!run_i) begin
      sched_d = SCH_LOOKUP;
    end else begin
      case (sched_q)
        SCH_LOOKUP: begin
          sched_d = SCH_LOAD;
        end
        SCH_LOAD: begin
          sched_d          = SCH_ISSUE;
          sym_d            = '0;
          level_d          = LEVEL_W'(2);
          chunk_d          = '0;
          g_op_d           = 1'b0;
          first_cycle_d    = 1'b1;
          current_frozen_d = next_frozen;
          current_all_d    = next_all;
          rd_row_d         = row_first;
          fast_d           = next_fast;
          fast_level_d     = next_fast_level;
          fast_class_d     = next_fast_class;
          pass_d           = next_fast && (next_fast_level == LEVEL_W'(1));
          span_d           = next_span;
        end
        SCH_ISSUE, SCH_AHEAD: begin
          if (issue_slot) begin
            first_cycle_d = 1'b0;
          end
          if (do_issue) begin
            sched_d = SCH_ISSUE;
            if (!last_chunk) begin
              chunk_d  = chunk_q + CHUNK_W'(1);
              rd_row_d = row_next_chunk;
            end else if (zero_load) begin
              load_next = 1'b1;
            end else if (fast_here) begin
              sched_d = SCH_NODE;
            end else if (!is_leaf) begin
              level_d  = level_q + LEVEL_W'(1);
              chunk_d  = '0;
              g_op_d   = 1'b0;
              rd_row_d = row_next_level;
            end else if (last_symbol) begin
              sched_d = SCH_DONE;
            end else if (ahead_ok) begin
              load_ahead = 1'b1;
            end else if (!current_all_q) begin
              sched_d = SCH_WAIT;
            end else begin
              load_next = 1'b1;
            end
          end
        end
        SCH_WAIT: begin
          if (surv_mine) begin
            load_next = 1'b1;
          end
        end
        SCH_PRE: begin
          first_cycle_d = 1'b0;
          if (pre_issue) begin
            sched_d = SCH_AHEAD;
            if (!is_leaf) begin
              level_d  = level_q + LEVEL_W'(1);
              chunk_d  = '0;
              g_op_d   = 1'b0;
              rd_row_d = row_next_level;
            end
          end
        end
        SCH_NODE: begin
          if ((node_finished || main_end) && !last_symbol) begin
            load_next = 1'b1;
          end
        end
        SCH_DONE: begin
        end
        default: begin
          sched_d = SCH_LOOKUP;
        end
      endcase

      if (load_next || load_ahead) begin
        sched_d          = load_ahead ? SCH_PRE : SCH_ISSUE;
        sym_d            = sym_next;
        level_d          = start_level_clamped;
        chunk_d          = '0;
        rd_row_d         = row_start;
        g_op_d           = (start_level >= LEVEL_W'(2));
        first_cycle_d    = 1'b1;
        current_frozen_d = next_frozen;
        current_all_d    = next_all;
        fast_d           = next_fast;
        fast_level_d     = next_fast_level;
        fast_class_d     = next_fast_class;
        pass_d           = next_fast && (next_fast_level == LEVEL_W'(1));
        span_d           = next_span;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_q             <= SCH_LOOKUP;
      sym_q               <= '0;
      level_q             <= LEVEL_W'(2);
      chunk_q             <= '0;
      g_op_q              <= 1'b0;
      first_cycle_q       <= 1'b0;
      current_frozen_q    <= '0;
      current_all_q       <= 1'b0;
      next_frozen_q       <= '0;
      next_all_q          <= 1'b0;
      next_fresh_q        <= 1'b0;
      rd_row_q            <= '0;
      fast_q              <= 1'b0;
      fast_level_q        <= '0;
      fast_class_q        <= NODE_MIXED;
      pass_q              <= 1'b0;
      span_q              <= SYM_W'(1);
      next_fast_bits_q    <= '0;
      next_fast_classes_q <= {LEVELS{NODE_MIXED}};
    end else begin
      sched_q             <= sched_d;
      sym_q               <= sym_d;
      level_q             <= level_d;
      chunk_q             <= chunk_d;
      g_op_q              <= g_op_d;
      first_cycle_q       <= first_cycle_d;
      current_frozen_q    <= current_frozen_d;
      current_all_q       <= current_all_d;
      next_frozen_q       <= next_frozen;
      next_all_q          <= next_all;
      next_fresh_q        <= sym_req_valid_o;
      rd_row_q            <= rd_row_d;
      fast_q              <= fast_d;
      fast_level_q        <= fast_level_d;
      fast_class_q        <= fast_class_d;
      pass_q              <= pass_d;
      span_q              <= span_d;
      next_fast_bits_q    <= next_fast_bits;
      next_fast_classes_q <= next_fast_classes;
    end
  end

  // ==========================================================================
  // Fast nodes
  // ==========================================================================

  // Node waits. The partial sums are awaited from the node's last op to its
  // last survivors, after which the look-up takes them beside their write,
  // or to its node_done, in whose cycle they are written. The node stays
  // open from its last capture op to node_done, so that a stopped candidate
  // ends only once its steps are out. The node_done of the node before
  // closes it, so a node whose last op issued in the cycle after the last
  // survivors of the node before is opened again behind that node_done.
  logic node_last_op;
  logic node_open_q;
  logic open_carry_q;

  assign node_last_op = do_issue && fast_here && last_chunk;

  logic long_drain;

  assign long_drain = (fast_class_q == NODE_RATE1 || fast_class_q == NODE_SPC) &&
                      ((leaf_level - fast_level_q) >= LEVEL_W'(5) ||
                       (n_level - fast_level_q) >= LEVEL_W'(7));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      long_drain_q <= 1'b0;
    end else if (cand_start_i) begin
      long_drain_q <= 1'b0;
    end else if (node_last_op && !zero_here) begin
      long_drain_q <= long_drain;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_done_q   <= 1'b0;
      psum_wait_q   <= 1'b0;
      psum_bypass_q <= 1'b0;
      bypass_done_q <= 1'b0;
      open_carry_q  <= 1'b0;
      node_open_q   <= 1'b0;
    end else begin
      node_done_q <= run_i && (sched_q == SCH_NODE) && node_finished && !load_next;
      psum_wait_q   <= run_i && ((psum_wait_q && !node_done && !main_end) ||
                                 (node_last_op && !last_symbol && !zero_here));
      psum_bypass_q <= run_i && psum_wait_q && main_end && !node_done;
      bypass_done_q <= psum_bypass_q;
      open_carry_q <= node_last_op && !zero_here && psum_bypass_q;
      node_open_q   <= !cand_start_i && ((node_open_q && !node_done_i) || open_carry_q ||
                                         (node_last_op && !zero_here));
    end
  end

  // Short-path nodes. A node stays open from its last op until its update
  // has come back from pruning. Updates come back in order, and every
  // short-path node open is older than a node of the long path.
  assign zero_op = node_last_op && zero_here;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_late_q <= 1'b0;
      zero_hold_q <= '0;
      zero_open_q <= '0;
    end else if (cand_start_i) begin
      zero_late_q <= 1'b0;
      zero_hold_q <= '0;
      zero_open_q <= '0;
    end else begin
      zero_late_q <= run_i && zero_op && !zero_load;
      if (zero_op) begin
        zero_hold_q <= ZERO_HOLD_W'(ZERO_HOLD) - ZERO_HOLD_W'(m_log2_i == M_LOG2_W'(LOG2_MMAX));
      end else if (zero_hold_q != '0) begin
        zero_hold_q <= zero_hold_q - ZERO_HOLD_W'(1);
      end
      zero_open_q <= zero_open_q + ZERO_OPEN_W'(zero_op)
                   - ZERO_OPEN_W'(node_end_i && zero_open_q != '0);
    end
  end

  assign node_open_o = node_open_q || zero_open_q != '0;

  // Capture. The PU output register holds an op's chunk three cycles after
  // its issue. Level-1 ops of a slot wider than a level-1 row fill one lane
  // group of the slot per chunk. The node's descriptor travels with its
  // chunks, because the walk may have moved on past a short-path node by its
  // first capture.
  typedef struct packed {
    logic                   first;
    logic                   last;
    logic [POS_W-1:0]       elem;
    logic [LANE_IDX_W-1:0]  lane_lo;
    logic [LANE_LOG2_W-1:0] width_log2;
    node_class_e            kind;
    logic [LEVEL_W-1:0]     level;
    logic [SYM_W-1:0]       symbol;
    logic                   node_last;
  } capture_t;

  capture_t                  cap_issue;
  capture_t [CAP_STAGES-1:0] cap_q;
  logic     [CAP_STAGES-1:0] cap_valid_q;

  always_comb begin
    cap_issue.first = (chunk_q == '0);
    cap_issue.last = last_chunk;
    cap_issue.elem = element;
    cap_issue.lane_lo = op_group_en_o ? LANE_IDX_W'(LANE_IDX_W'(op_group_o) << L1_ROW_LOG2) : '0;
    cap_issue.width_log2 = (size_log2 < chunk_log2) ? LANE_LOG2_W'(size_log2) :
                                                      LANE_LOG2_W'(chunk_log2);
    cap_issue.kind = fast_class_q;
    cap_issue.level = fast_level_q;
    cap_issue.symbol = sym_q;
    cap_issue.node_last = last_symbol;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_valid_q <= '0;
    end else begin
      cap_valid_q <= {cap_valid_q[CAP_STAGES-2:0], do_issue && fast_here};
    end
  end

  always_ff @(posedge clk_i) begin
    cap_q <= {cap_q[CAP_STAGES-2:0], cap_issue};
  end

  assign cap_valid_o      = cap_valid_q[CAP_STAGES-1];
  assign cap_last_o       = cap_q[CAP_STAGES-1].last;
  assign cap_elem_o       = cap_q[CAP_STAGES-1].elem;
  assign cap_lane_lo_o    = cap_q[CAP_STAGES-1].lane_lo;
  assign cap_width_log2_o = cap_q[CAP_STAGES-1].width_log2;

  // The node starts with its first capture, by when the decision before it
  // has reached the slot table
  assign node_start_o     = cap_valid_o && cap_q[CAP_STAGES-1].first;
  assign node_kind_o      = cap_q[CAP_STAGES-1].kind;
  assign node_level_o     = cap_q[CAP_STAGES-1].level;
  assign node_size_log2_o = NODE_SIZE_W'(n_level - cap_q[CAP_STAGES-1].level);
  assign node_base_o      = POS_W'(POS_W'(cap_q[CAP_STAGES-1].symbol) << m_log2_i);
  assign node_last_o      = cap_q[CAP_STAGES-1].node_last;


  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ASSERT(a_chunk_range, issue_slot |-> 32'(chunk_q) < (32'd1 << count_log2))
  `CFY_ASSERT(a_level_range, issue_slot |-> level_q >= LEVEL_W'(2) && level_q <= leaf_level)
  `CFY_ASSERT(a_symbol_range, issue_slot |-> 32'(sym_q) < 32'(sym_count))
  `CFY_ASSERT(a_shape, run_i |-> n_level >= LEVEL_W'(LOG2_NMIN) && n_level <= LEVEL_W'(LOG2_NMAX))
  `CFY_ASSERT(a_m_range, run_i |-> m_log2_i <= M_LOG2_W'(LOG2_MMAX))
  `CFY_ASSERT(a_wait_nonfrozen, sched_q == SCH_WAIT && surv_mine |-> !surv_all_frozen_i)
  `CFY_ASSERT(a_ahead_nonfrozen, sched_q == SCH_AHEAD && surv_prev |-> !surv_all_frozen_i)
  `CFY_ASSERT_NEVER(a_ahead_early, run_i && sched_q == SCH_PRE && surv_prev)
  `CFY_ASSERT(a_ahead_computed, ahead_state |-> $past(sched_q) == SCH_AHEAD)
  `CFY_ASSERT(a_pre_one_chunk, pre_issue |-> last_chunk && g_op_q && !is_l1)
  `CFY_ASSERT(a_pre_early_shape,
              sched_q == SCH_PRE && pre_early_q |-> l_log2_i == '0 && m_log2_i == '0)
  `CFY_ASSERT_NEVER(a_pending_fork, written_pending_q && surv_valid_i && !surv_all_frozen_i)
  `CFY_ASSERT_NEVER(a_frozen_twice, frozen_now && frozen_early)
  `CFY_ASSERT_NEVER(a_frozen_ahead_twice, frozen_ahead && (frozen_now || frozen_early))
  `CFY_ASSERT(a_frozen_symbol, frozen_valid_o |-> frozen_next == frozen_early)
  `CFY_ASSERT_NEVER(a_l1_leaf, psum_l1_req_valid_o && is_leaf)
  `CFY_ASSERT(a_lookup_load, load_next || load_ahead |-> lookup_load)
  `CFY_ASSERT(a_start_fast,
              run_i && issue_slot && is_leaf && !last_symbol |->
              start_fast == (next_fast && next_fast_level == start_level))
  `CFY_ASSERT_NEVER(a_lookup_first, lookup_load && next_single && sym_first)
  `CFY_ASSERT_NEVER(a_ahead_first, sched_q == SCH_AHEAD && first_cycle_q)
  `CFY_ASSERT(a_row_ahead, issue_slot || pre_issue |-> rd_row_q == read_row(level_q, chunk_q))

  // Fast nodes. The select and the op issued with it are never held, so no
  // staging register may be full and no partial sums awaited by then.
  `CFY_ASSERT_NEVER(a_node_leaf, issue_slot && fast_here && is_leaf)
  `CFY_ASSERT_NEVER(a_node_ahead,
                   (pre_issue || ahead_state) && (psum_wait_q || (node_busy_i && long_drain_q)))
  `CFY_ASSERT_NEVER(a_zero_beside_stage, zero_op && node_busy_i && long_drain_q)
  `CFY_ASSERT_NEVER(a_node_select_busy, ahead_state && node_busy_i)
  `CFY_ASSERT_NEVER(a_node_pre, pre_issue && fast_here)
  `CFY_ASSERT(
      a_node_level,
      fast_q && issue_slot |-> fast_level_q >= LEVEL_W'(1) && fast_level_q < leaf_level && level_q <= fast_level_q + 1)
  `CFY_ASSERT(a_pass_shape,
              pass_q && issue_slot |-> is_l1 && !g_op_q && fast_level_q == LEVEL_W'(1))
  `CFY_ASSERT(a_node_done_wait,
              run_i && node_done_i |-> sched_q == SCH_NODE || psum_wait_q || $past(psum_bypass_q))
  // The partial sums of a node reach the look-up of its first op only when
  // they are written in the cycle after its issue, the select cycle
  `CFY_ASSERT(a_psum_bypass, psum_bypass_q |=> node_done_i)
  `CFY_ASSERT(a_bypass_after_end, psum_bypass_q |-> $past(main_end))
  `CFY_ASSERT_NEVER(a_frozen_beside_node_write, psum_bypass_q && frozen_valid_o)
  `CFY_ASSERT(a_psum_with_done, node_done_i |=> node_psum_done_i)
  `CFY_ASSERT(a_psum_after_done, node_psum_done_i |-> $past(node_done_i))
  `CFY_ASSERT(
      a_capture_lanes,
      cap_valid_o |-> 32'(cap_lane_lo_o) + (32'd1 << cap_width_log2_o) <= (32'd1 << lane_log2))
  `CFY_ASSERT(a_node_span, fast_q |-> (32'(sym_q) & (32'(span_q) - 32'd1)) == 0)
  `CFY_ASSERT_NEVER(a_zero_frozen_alone, frozen_zero && (frozen_now || frozen_early || frozen_ahead))
  `CFY_ASSERT_NEVER(a_zero_open_wrap, zero_op && zero_open_q == '1)
  `CFY_ASSERT_NEVER(a_zero_late_twice, zero_late_q && zero_op)
  `CFY_ASSERT(a_zero_late_state, run_i && zero_late_q |-> sched_q == SCH_NODE)

  // ==========================================================================
  // Cover points
  // ==========================================================================

`ifdef CFY_ASSERT_ENABLED
  // A decided symbol whose next g runs ahead, or falls back to issue after
  // the decision, by symbol size and list size
  logic ahead_fallback;
  logic ahead_chunks;

  assign ahead_fallback = do_issue && last_chunk && is_leaf && !last_symbol && !current_all_q &&
                          !ahead_ok;
  assign ahead_chunks = ahead_fallback && (start_size_log2 > LEVEL_W'(lane_log2));

  // Positions active before each decision, and those that a survivor takes
  // as its source
  logic [LMAX-1:0] prior_active_q;
  logic [LMAX-1:0] source_taken;
  logic            source_dies;

  always_comb begin
    source_taken = '0;
    for (int i = 0; i < LMAX; i++) begin
      if (surv_i[i].active) begin
        source_taken[surv_i[i].source] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prior_active_q <= LMAX'(1);
    end else if (cand_start_i) begin
      prior_active_q <= LMAX'(1);
    end else if (surv_valid_i) begin
      for (int i = 0; i < LMAX; i++) begin
        prior_active_q[i] <= surv_i[i].active;
      end
    end
  end

  assign source_dies = (prior_active_q & ~source_taken) != '0;

  for (genvar m = 0; m <= LOG2_MMAX; m++) begin : g_cover_m
    `CFY_COVER(c_ahead_taken, sel_issue && m_log2_i == M_LOG2_W'(m))
    `CFY_COVER(c_ahead_leaf, sel_issue && ahead_leaf_q && m_log2_i == M_LOG2_W'(m))
    `CFY_COVER(c_ahead_fallback, ahead_fallback && m_log2_i == M_LOG2_W'(m))
  end

  for (genvar l = 0; l <= LOG2_LMAX; l++) begin : g_cover_l
    `CFY_COVER(c_ahead_taken, sel_issue && l_log2_i == L_LOG2_W'(l))
    `CFY_COVER(c_ahead_fallback, ahead_fallback && l_log2_i == L_LOG2_W'(l))
  end

  for (genvar c = 1; c <= 4; c++) begin : g_cover_node
    `CFY_COVER(c_node_kind, node_start_o && node_kind_o == node_class_e'(c))
  end

  `CFY_COVER(c_node_pass, node_start_o && node_level_o == LEVEL_W'(1))
  `CFY_COVER(c_node_chunks, cap_valid_o && !cap_last_o)
  `CFY_COVER(c_node_after_node, do_issue && fast_here && (psum_wait_q || psum_bypass_q))
  `CFY_COVER(c_node_bypass_issue, do_issue && psum_bypass_q)
  `CFY_COVER(c_node_hold_busy, issue_slot && issue_hold && node_busy_i)
  `CFY_COVER(c_node_hold_psum, issue_slot && issue_hold && psum_wait_q)
  `CFY_COVER(c_node_last, done_o && sched_q == SCH_NODE)
  `CFY_COVER(c_node_stopped, run_i && stop_i && sched_q == SCH_NODE)
  `CFY_COVER(c_ahead_stopped, run_i && stop_i && (sched_q == SCH_PRE || sched_q == SCH_AHEAD))
  `CFY_COVER(c_ahead_chunks, ahead_chunks)
  `CFY_COVER(c_ahead_source_dies, sel_issue && source_dies)
  `CFY_COVER(c_ahead_early_term,
             run_i && early_term_i && (sched_q == SCH_PRE || sched_q == SCH_AHEAD))
`endif

`ifdef CFY_ASSERT_ON
`ifndef SYNTHESIS
  // Node last written on each level, so that every read hits the node on
  // the current symbol's path and never data that a later node overwrote
  logic [LEVELS-1:0]            node_known_q;
  logic [LEVELS-1:0][SYM_W-1:0] node_q;
  logic [ SYM_W-1:0]            parent_node;

  assign parent_node = sym_q >> (leaf_level - parent_level);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_known_q <= '0;
      node_q       <= '0;
    end else if (cand_start_i) begin
      node_known_q <= '0;
    end else if ((do_issue || pre_issue) && last_chunk && !is_leaf && !pass_q && !zero_here) begin
      node_known_q[level_q] <= 1'b1;
      node_q[level_q]       <= sym_q >> (leaf_level - level_q);
    end
  end

  `CFY_ASSERT(
      a_read_generation,
      (do_issue || pre_issue) && !is_l1 |-> node_known_q[parent_level] && node_q[parent_level] == parent_node)
`endif
`endif

  logic unused_surv;
  assign unused_surv = ^{surv_all_frozen_i, surv_i, early_term_i, node_psum_done_i};

endmodule
