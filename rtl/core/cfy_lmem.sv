// ============================================================================
// cfy_lmem.sv : message memories, crossbar and operand select
// ============================================================================

`include "cfy_assert.svh"

module cfy_lmem
  import cfy_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input core_cfg_t cfg_i,

    // level-1 store writes from cfy_pcms
    input logic      l1_wr_valid_i,
    input l1_write_t l1_wr_i,

    // read pointers and partial sums from cfy_path
    input logic [ LMAX-1:0][LEVELS-1:0][SLOT_W-1:0] rd_ptr_i,
    input logic [LANES-1:0]                         psum_lanes_i,
    input logic [LANES-1:0]                         psum_l1_lo_i,
    input logic [LANES-1:0]                         psum_l1_hi_i,

    // op issue from cfy_seq
    input logic                   op_valid_i,
    input logic                   op_l1_i,
    input logic                   op_l1_right_i,
    input logic                   op_l1_hi16_i,
    input logic [   L1_ROW_W-1:0] op_l1_lo_row_i,
    input logic [   L1_ROW_W-1:0] op_l1_hi_row_i,
    input logic [    LEVEL_W-1:0] op_rd_level_i,
    input logic [   LL_ROW_W-1:0] op_rd_lo_row_i,
    input logic [   LL_ROW_W-1:0] op_rd_hi_row_i,
    input logic                   op_fold_i,
    input logic [LANE_LOG2_W-1:0] op_fold_log2_i,
    input logic                   op_wr_i,
    input logic                   op_wr_bank_i,
    input logic [   LL_ROW_W-1:0] op_wr_row_i,

    // look-ahead select, a writer in the execute stage of the next cycle
    input logic                sel_valid_i,
    input logic                sel_wr_i,
    input logic                sel_wr_bank_i,
    input logic [LL_ROW_W-1:0] sel_wr_row_i,

    // processing units
    input  msg_t [LANES-1:0] pu_out_i,
    output msg_t [LANES-1:0] opnd_a_o,
    output msg_t [LANES-1:0] opnd_b_o,
    output logic [LANES-1:0] opnd_beta_o
);

  localparam int unsigned ENTRY_W = 3 * L1_W;
  localparam int unsigned ROW_BITS = LANES * MSG_W;
  localparam int unsigned MIN_QUARTER_LOG2 = LOG2_NMIN - 2;

  typedef logic [ENTRY_W-1:0] l1_entry_t;

  // ==========================================================================
  // Operand stage control
  // ==========================================================================

  logic                   exec_valid_q;
  logic                   exec_l1_q;
  logic                   exec_l1_right_q;
  logic                   exec_l1_hi16_q;
  logic [    LEVEL_W-1:0] exec_level_q;
  logic                   exec_fold_q;
  logic [LANE_LOG2_W-1:0] exec_fold_log2_q;
  logic                   exec_wr_q;
  logic                   exec_wr_bank_q;
  logic [   LL_ROW_W-1:0] exec_wr_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exec_valid_q <= 1'b0;
      exec_wr_q    <= 1'b0;
    end else begin
      exec_valid_q <= op_valid_i;
      exec_wr_q    <= op_valid_i && op_wr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    exec_l1_q        <= op_l1_i;
    exec_l1_right_q  <= op_l1_right_i;
    exec_l1_hi16_q   <= op_l1_hi16_i;
    exec_level_q     <= op_rd_level_i;
    exec_fold_q      <= op_fold_i;
    exec_fold_log2_q <= op_fold_log2_i;
    exec_wr_bank_q   <= op_wr_bank_i;
    exec_wr_row_q    <= op_wr_row_i;
  end

  // ==========================================================================
  // Write pipeline and forwarding tags
  // ==========================================================================

  // An op computes one cycle after its operand select and writes its row
  // one cycle later still. The bank returns old data for the three reads
  // issued before the write lands, so those take the result from the PU
  // output register or from the copy kept one cycle longer. A look-ahead
  // select joins this pipeline as if it had issued one cycle before, which
  // no op did.
  logic                sel_wr;
  logic                tag_wr;
  logic                tag_wr_bank;
  logic [LL_ROW_W-1:0] tag_wr_row;
  logic                pu_wr_q;
  logic                pu_wr_bank_q;
  logic [LL_ROW_W-1:0] pu_wr_row_q;
  logic                write_valid_q;
  logic                write_bank_q;
  logic [LL_ROW_W-1:0] write_row_q;
  msg_t [   LANES-1:0] prev_data_q;

  assign sel_wr      = sel_valid_i && sel_wr_i;
  assign tag_wr      = exec_wr_q || sel_wr;
  assign tag_wr_bank = sel_wr ? sel_wr_bank_i : exec_wr_bank_q;
  assign tag_wr_row  = sel_wr ? sel_wr_row_i : exec_wr_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pu_wr_q       <= 1'b0;
      write_valid_q <= 1'b0;
    end else begin
      pu_wr_q       <= tag_wr;
      write_valid_q <= pu_wr_q;
    end
  end

  always_ff @(posedge clk_i) begin
    pu_wr_bank_q <= tag_wr_bank;
    pu_wr_row_q  <= tag_wr_row;
    write_bank_q <= pu_wr_bank_q;
    write_row_q  <= pu_wr_row_q;
  end

  always_ff @(posedge clk_i) begin
    if (write_valid_q) begin
      prev_data_q <= pu_out_i;
    end
  end

  // ==========================================================================
  // Lower and upper LL banks
  // ==========================================================================

  logic                re_ll;
  logic [ROW_BITS-1:0] ram_lo_rdata;
  logic [ROW_BITS-1:0] ram_hi_rdata;

  assign re_ll = op_valid_i && !op_l1_i;

  cfy_ram_1r1w #(
      .WIDTH       (ROW_BITS),
      .DEPTH       (LL_ROWS),
      .MIN_UTIL_PCT(SIZED_RAM_MIN_UTIL_PCT)
  ) u_bank_lo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_valid_q && !write_bank_q),
      .waddr_i(write_row_q),
      .wdata_i(pu_out_i),
      .re_i   (re_ll),
      .raddr_i(op_rd_lo_row_i),
      .rdata_o(ram_lo_rdata)
  );

  cfy_ram_1r1w #(
      .WIDTH       (ROW_BITS),
      .DEPTH       (LL_ROWS),
      .MIN_UTIL_PCT(SIZED_RAM_MIN_UTIL_PCT)
  ) u_bank_hi (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_valid_q && write_bank_q),
      .waddr_i(write_row_q),
      .wdata_i(pu_out_i),
      .re_i   (re_ll && !op_fold_i),
      .raddr_i(op_rd_hi_row_i),
      .rdata_o(ram_hi_rdata)
  );

  // ==========================================================================
  // Forwarding decisions
  // ==========================================================================

  // Each match is decided in the issue cycle against the tags of the three
  // ops ahead and registered, so that the lane selects start from flops
  logic fwd_lo_pu_d;
  logic fwd_hi_pu_d;
  logic fwd_lo_write_d;
  logic fwd_hi_write_d;
  logic fwd_lo_prev_d;
  logic fwd_hi_prev_d;
  logic fwd_lo_pu_q;
  logic fwd_hi_pu_q;
  logic fwd_lo_write_q;
  logic fwd_hi_write_q;
  logic fwd_lo_prev_q;
  logic fwd_hi_prev_q;

  assign fwd_lo_pu_d    = tag_wr && !tag_wr_bank && (tag_wr_row == op_rd_lo_row_i);
  assign fwd_hi_pu_d    = tag_wr && tag_wr_bank && (tag_wr_row == op_rd_hi_row_i);
  assign fwd_lo_write_d = pu_wr_q && !pu_wr_bank_q && (pu_wr_row_q == op_rd_lo_row_i);
  assign fwd_hi_write_d = pu_wr_q && pu_wr_bank_q && (pu_wr_row_q == op_rd_hi_row_i);
  assign fwd_lo_prev_d  = write_valid_q && !write_bank_q && (write_row_q == op_rd_lo_row_i);
  assign fwd_hi_prev_d  = write_valid_q && write_bank_q && (write_row_q == op_rd_hi_row_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_lo_pu_q    <= 1'b0;
      fwd_hi_pu_q    <= 1'b0;
      fwd_lo_write_q <= 1'b0;
      fwd_hi_write_q <= 1'b0;
      fwd_lo_prev_q  <= 1'b0;
      fwd_hi_prev_q  <= 1'b0;
    end else begin
      fwd_lo_pu_q    <= fwd_lo_pu_d;
      fwd_hi_pu_q    <= fwd_hi_pu_d;
      fwd_lo_write_q <= fwd_lo_write_d;
      fwd_hi_write_q <= fwd_hi_write_d;
      fwd_lo_prev_q  <= fwd_lo_prev_d;
      fwd_hi_prev_q  <= fwd_hi_prev_d;
    end
  end

  // ==========================================================================
  // Row select among banks and forwarding
  // ==========================================================================

  msg_t [LANES-1:0] lo_row;
  msg_t [LANES-1:0] hi_row;

  always_comb begin
    if (fwd_lo_write_q) begin
      lo_row = pu_out_i;
    end else if (fwd_lo_prev_q) begin
      lo_row = prev_data_q;
    end else begin
      lo_row = ram_lo_rdata;
    end
    if (fwd_hi_write_q) begin
      hi_row = pu_out_i;
    end else if (fwd_hi_prev_q) begin
      hi_row = prev_data_q;
    end else begin
      hi_row = ram_hi_rdata;
    end
  end

  // ==========================================================================
  // Slice crossbar and fold
  // ==========================================================================

  logic [LANE_LOG2_W-1:0]             lane_shift;
  logic [ LANE_IDX_W-1:0]             lane_mask;
  logic [       LMAX-1:0][SLOT_W-1:0] level_ptr;
  msg_t [      LANES-1:0]             xbar_lo;
  msg_t [      LANES-1:0]             xbar_hi;
  msg_t [      LANES-1:0]             fold_hi;

  assign lane_shift = LANE_LOG2_W'(LANE_IDX_W) - LANE_LOG2_W'(cfg_i.l_log2);
  assign lane_mask  = LANE_IDX_W'(((LANE_IDX_W + 1)'(1) << lane_shift) - (LANE_IDX_W + 1)'(1));

  for (genvar s = 0; s < LMAX; s++) begin : g_ptr
    assign level_ptr[s] = rd_ptr_i[s][exec_level_q];
  end

  // Each lane selects among LMAX candidates
  for (genvar j = 0; j < LANES; j++) begin : g_xbar
    logic [LANE_IDX_W-1:0] source_lane;

    assign source_lane = g_xbar_lane(LANE_IDX_W'(j), level_ptr, lane_shift, lane_mask);
    assign xbar_lo[j]  = lo_row[source_lane];
    assign xbar_hi[j]  = hi_row[source_lane];
  end

  // A node smaller than a slot keeps both halves in one row
  for (genvar j = 0; j < LANES; j++) begin : g_fold
    always_comb begin
      fold_hi[j] = xbar_lo[j];
      for (int f = 0; f < LANE_IDX_W; f++) begin
        if (exec_fold_log2_q == LANE_LOG2_W'(f)) begin
          fold_hi[j] = xbar_lo[(j+(1<<f))%LANES];
        end
      end
    end
  end

  // ==========================================================================
  // Level-1 operands
  // ==========================================================================

  l1_entry_t [L1_LANES-1:0] l1_lo;
  l1_entry_t [L1_LANES-1:0] l1_hi;
  logic      [   LANES-1:0] beta_lo;
  logic      [   LANES-1:0] beta_hi;
  logic                     beta_hi_shift;
  logic                     narrow_slot;

  cfy_l1_store #(
      .LANE_COUNT(L1_LANES),
      .ROWS      (L1_ROWS)
  ) u_l1 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(l1_wr_valid_i),
      .wr_i      (l1_wr_i),
      .re_i      (op_valid_i && op_l1_i),
      .lo_row_i  (op_l1_lo_row_i),
      .hi_row_i  (op_l1_hi_row_i),
      .lo_o      (l1_lo),
      .hi_o      (l1_hi)
  );

  // Both halves of the level-1 partial sums arrive with the op. At N = 32
  // the upper quarter's partial sums sit eight lanes up.
  assign beta_lo       = psum_l1_lo_i;
  assign beta_hi_shift = exec_fold_q && (exec_fold_log2_q == LANE_LOG2_W'(MIN_QUARTER_LOG2));
  assign beta_hi       = beta_hi_shift ? (psum_l1_hi_i >> (NMIN / 4)) : psum_l1_hi_i;
  assign narrow_slot   = (cfg_i.l_log2 == L_LOG2_W'(LOG2_LMAX));

  msg_t [LANES-1:0] l1_a;
  msg_t [LANES-1:0] l1_b;

  for (genvar j = 0; j < LANES; j++) begin : g_l1
    logic      [L1_LANE_LOG2-1:0] index;
    logic      [L1_LANE_LOG2-1:0] index_fold;
    l1_entry_t                    entry_a;
    l1_entry_t                    entry_b;
    l1_msg_t                      value_a;
    l1_msg_t                      value_b;

    assign index = {
      narrow_slot ? exec_l1_hi16_q : 1'(j / MIN_SLOT_LANES % 2), MIN_SLOT_LOG2'(j % MIN_SLOT_LANES)
    };
    assign index_fold = index + L1_LANE_LOG2'(1 << exec_fold_log2_q);
    assign entry_a = l1_lo[index];
    assign entry_b = exec_fold_q ? l1_lo[index_fold] : l1_hi[index];

    always_comb begin
      if (!exec_l1_right_q) begin
        value_a = l1_msg_t'(entry_a[2*L1_W+:L1_W]);
        value_b = l1_msg_t'(entry_b[2*L1_W+:L1_W]);
      end else begin
        value_a = beta_lo[j] ? l1_msg_t'(entry_a[0+:L1_W]) : l1_msg_t'(entry_a[L1_W+:L1_W]);
        value_b = beta_hi[j] ? l1_msg_t'(entry_b[0+:L1_W]) : l1_msg_t'(entry_b[L1_W+:L1_W]);
      end
    end

    assign l1_a[j] = msg_t'(value_a);
    assign l1_b[j] = msg_t'(value_b);
  end

  // ==========================================================================
  // Operand register and result bypass
  // ==========================================================================

  msg_t [     LANES-1:0] opnd_a_d;
  msg_t [     LANES-1:0] opnd_b_d;
  msg_t [     LANES-1:0] opnd_a_q;
  msg_t [     LANES-1:0] opnd_b_q;
  logic [     LANES-1:0] opnd_beta_q;
  logic                  bypass_a;
  logic                  bypass_b;
  logic                  bypass_b_fold;
  logic                  a_reg_q;
  logic                  a_pu_q;
  logic                  b_reg_q;
  logic                  b_pu_q;
  logic [LANE_IDX_W-1:0] b_fold_q;
  logic                  fwd_select_q;

  for (genvar j = 0; j < LANES; j++) begin : g_opnd
    assign opnd_a_d[j] = exec_l1_q ? l1_a[j] : xbar_lo[j];
    assign opnd_b_d[j] = exec_l1_q ? l1_b[j] : (exec_fold_q ? fold_hi[j] : xbar_hi[j]);
  end

  always_ff @(posedge clk_i) begin
    opnd_a_q    <= opnd_a_d;
    opnd_b_q    <= opnd_b_d;
    opnd_beta_q <= psum_lanes_i;
  end

  // The op right after a writer takes the result from the PU output register
  // instead. That level was just written, so every read pointer names the
  // own slice and the crossbar would pass the row straight through.
  assign bypass_a      = exec_valid_q && !exec_l1_q && fwd_lo_pu_q;
  assign bypass_b      = exec_valid_q && !exec_l1_q && !exec_fold_q && fwd_hi_pu_q;
  assign bypass_b_fold = exec_valid_q && !exec_l1_q && exec_fold_q && fwd_lo_pu_q;

  // Operand sources, one-hot, so that the select after the operand register
  // is one AND-OR level on a register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_select_q <= 1'b0;
      a_reg_q      <= 1'b1;
      a_pu_q       <= 1'b0;
      b_reg_q      <= 1'b1;
      b_pu_q       <= 1'b0;
      b_fold_q     <= '0;
    end else begin
      fwd_select_q <= sel_wr;
      a_reg_q      <= !bypass_a;
      a_pu_q       <= bypass_a;
      b_reg_q      <= !bypass_b && !bypass_b_fold;
      b_pu_q       <= bypass_b || (bypass_b_fold && 32'(exec_fold_log2_q) >= LANE_IDX_W);
      for (int f = 0; f < LANE_IDX_W; f++) begin
        b_fold_q[f] <= bypass_b_fold && exec_fold_log2_q == LANE_LOG2_W'(f);
      end
    end
  end

  for (genvar j = 0; j < LANES; j++) begin : g_bypass
    always_comb begin
      opnd_a_o[j] = ({MSG_W{a_pu_q}} & pu_out_i[j]) | ({MSG_W{a_reg_q}} & opnd_a_q[j]);
      opnd_b_o[j] = ({MSG_W{b_pu_q}} & pu_out_i[j]) | ({MSG_W{b_reg_q}} & opnd_b_q[j]);
      for (int f = 0; f < LANE_IDX_W; f++) begin
        opnd_b_o[j] = opnd_b_o[j] | ({MSG_W{b_fold_q[f]}} & pu_out_i[(j+(1<<f))%LANES]);
      end
    end
  end

  assign opnd_beta_o = opnd_beta_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ASSERT_KNOWN(a_op_known, {op_valid_i, op_wr_i})
  `CFY_ASSERT(
      a_rd_row_range,
      op_valid_i && !op_l1_i |-> 32'(op_rd_lo_row_i) < LL_ROWS && 32'(op_rd_hi_row_i) < LL_ROWS)
  `CFY_ASSERT(a_wr_row_range, op_valid_i && op_wr_i |-> 32'(op_wr_row_i) < LL_ROWS)
  `CFY_ASSERT(
      a_rd_level_range,
      op_valid_i && !op_l1_i |-> op_rd_level_i >= LEVEL_W'(2) && 32'(op_rd_level_i) < LEVELS)
  `CFY_ASSERT(a_fold_range, op_valid_i && op_fold_i && !op_l1_i |-> op_fold_log2_i < lane_shift)
  `CFY_ASSERT_NEVER(a_l1_busy, l1_wr_valid_i && op_valid_i && op_l1_i)
  `CFY_ASSERT_NEVER(a_rd_stale, exec_valid_q && !exec_l1_q && fwd_lo_write_q && fwd_lo_prev_q)
  `CFY_ASSERT_NEVER(a_select_slot, sel_valid_i && exec_valid_q)

`ifdef CFY_ASSERT_ON
`ifndef SYNTHESIS
  // A read that takes the PU output register skips the crossbar, so every
  // active slot's pointer of the level read must name its own slot. After a
  // plain writer this holds in the read cycle. A selected row is arranged by
  // new slot while the pointers of its level still hold their values from
  // before the decision, and the level pulse of the select is held behind
  // the writes of the ops after it. The read of a selected row therefore
  // opens a check, closed once the pointers of that level name own slots,
  // and that level must not pass the crossbar while it is open.
  localparam int unsigned SELECT_OWN_CYCLES = LEVELS + 1;
  localparam int unsigned SELECT_AGE_W = $clog2(SELECT_OWN_CYCLES + 1);

  logic                    bypass_read;
  logic                    own_slices;
  logic                    select_own;
  logic                    select_open_q;
  logic [     LEVEL_W-1:0] select_level_q;
  logic [SELECT_AGE_W-1:0] select_age_q;
  logic                    select_overdue;

  assign bypass_read = exec_valid_q && !exec_l1_q && (fwd_lo_pu_q || (!exec_fold_q && fwd_hi_pu_q));

  always_comb begin
    own_slices = 1'b1;
    select_own = 1'b1;
    for (int s = 0; s < LMAX; s++) begin
      if (s < (1 << cfg_i.l_log2)) begin
        if (level_ptr[s] != SLOT_W'(s)) own_slices = 1'b0;
        if (rd_ptr_i[s][select_level_q] != SLOT_W'(s)) select_own = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_open_q  <= 1'b0;
      select_level_q <= '0;
      select_age_q   <= '0;
    end else if (bypass_read && fwd_select_q) begin
      select_open_q  <= 1'b1;
      select_level_q <= exec_level_q;
      select_age_q   <= '0;
    end else if (select_open_q) begin
      select_open_q <= !select_own;
      if (32'(select_age_q) < SELECT_OWN_CYCLES) select_age_q <= select_age_q + 1'b1;
    end
  end

  assign select_overdue = select_open_q && !select_own && 32'(select_age_q) >= SELECT_OWN_CYCLES;

  `CFY_ASSERT_NEVER(a_bypass_own, (bypass_read && !fwd_select_q && !own_slices) || select_overdue)
  `CFY_ASSERT_NEVER(
      a_select_crossbar,
      select_open_q && !select_own && exec_valid_q && !exec_l1_q && exec_level_q == select_level_q)
  `CFY_ASSERT_NEVER(a_select_reopen, bypass_read && fwd_select_q && select_open_q && !select_own)
  `CFY_COVER(c_select_own_late, select_open_q && !select_own)
`endif
`endif


  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.n_log2, cfg_i.m_log2, cfg_i.q, cfg_i.k, cfg_i.crc_len,
                        cfg_i.crc_poly, cfg_i.crc_init, cfg_i.id, cfg_i.et_threshold,
                        cfg_i.table_half, cfg_i.tag, cfg_i.index, cfg_i.comb_updated, cfg_i.fast};

endmodule
