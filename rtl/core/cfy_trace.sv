// ============================================================================
// cfy_trace.sv : survivor memory, traceback and payload beats
// ============================================================================

`include "cfy_assert.svh"

module cfy_trace
  import cfy_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         cand_start_i,
    input  logic                         wr_buf_i,
    input  logic        [  M_LOG2_W-1:0] m_log2_i,
    input  logic                         surv_valid_i,
    input  survivor_t   [      LMAX-1:0] surv_i,
    input  sym_info_t                    surv_info_i,
    input  logic                         stage_valid_i,
    input  node_stage_t                  stage_i,
    output logic                         node_taken_o,
    input  logic                         tb_start_i,
    input  logic                         tb_buf_i,
    input  logic        [    SLOT_W-1:0] tb_position_i,
    input  logic        [       K_W-1:0] tb_payload_bits_i,
    output logic                         tb_busy_o,
    output logic                         beat_valid_o,
    input  logic                         beat_ready_i,
    output logic        [AXI_DATA_W-1:0] beat_data_o,
    output logic                         beat_last_o
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned ROW_SYMBOLS = 8;
  localparam int unsigned ENTRY_W = $clog2(ROW_SYMBOLS);
  localparam logic [ENTRY_W-1:0] LAST_ENTRY = ENTRY_W'(ROW_SYMBOLS - 1);
  localparam int unsigned ROWS = SYM_MAX / ROW_SYMBOLS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned COUNT_W = $clog2(SYM_MAX + 1);
  localparam int unsigned ROW_BITS = ROW_SYMBOLS * MMAX;
  localparam int unsigned ROW_CNT_W = $clog2(ROW_BITS + 1);
  localparam int unsigned ACC_BITS = AXI_DATA_W + 2 * ROW_BITS;
  localparam int unsigned FILL_W = $clog2(ACC_BITS + 1);

  // One decided symbol of the survivor memory. Frozen bits at and above M are
  // stored set, so the traceback needs no configuration.
  typedef struct packed {
    logic [SYM_W-1:0]            symbol;
    logic [MMAX-1:0]             frozen;
    logic [LMAX-1:0][SLOT_W-1:0] source;
    logic [LMAX-1:0][HYP_W-1:0]  hyp;
  } surv_entry_t;

  typedef surv_entry_t [ROW_SYMBOLS-1:0] surv_row_t;

  // One traced row: its information bits packed from bit 0, and their count
  typedef struct packed {
    logic [ROW_CNT_W-1:0] count;
    logic [ROW_BITS-1:0]  bits;
  } decision_row_t;

  localparam int unsigned SURV_ROW_W = $bits(surv_row_t);
  localparam int unsigned DECISION_ROW_W = $bits(decision_row_t);

  // ==========================================================================
  // Survivor writes
  // ==========================================================================

  logic                                   wr_buf_q;
  logic        [BUFFERS-1:0][COUNT_W-1:0] count_q;
  surv_row_t                              staging_q;
  surv_row_t                              staging_d;
  surv_entry_t                            entry;
  logic                                   info_symbol;
  logic                                   frozen_last;
  logic        [ENTRY_W-1:0]              entry_index;
  logic                                   row_we;
  logic        [    ROW_W:0]              row_waddr;
  surv_row_t                              row_wdata;
  logic        [   MMAX-1:0]              beyond_m;
  logic                                   node_run;
  logic                                   node_row_we;
  logic        [  ENTRY_W:0]              node_count;
  surv_row_t                              node_row;

  assign info_symbol = surv_valid_i && !surv_info_i.all_frozen && !surv_info_i.node;
  assign frozen_last = surv_valid_i && surv_info_i.all_frozen && surv_info_i.last
                       && !surv_info_i.node;
  assign entry_index = count_q[wr_buf_q][ENTRY_W-1:0];

  // The symbol size is taken at candidate start, away from the row paths
  logic [M_LOG2_W-1:0] m_log2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) m_log2_q <= '0;
    else if (cand_start_i) m_log2_q <= m_log2_i;
  end

  always_comb begin
    for (int j = 0; j < MMAX; j++) beyond_m[j] = (j >= (1 << m_log2_q));
    entry.symbol = surv_info_i.symbol;
    entry.frozen = surv_info_i.frozen | beyond_m;
    for (int i = 0; i < LMAX; i++) begin
      entry.source[i] = surv_i[i].source;
      entry.hyp[i]    = surv_i[i].hyp;
    end
    staging_d              = staging_q;
    staging_d[entry_index] = entry;
  end

  // A row is written when it fills and at the last symbol, whose row may be
  // partly filled
  assign row_we    = (info_symbol && (entry_index == LAST_ENTRY || surv_info_i.last))
                   || (frozen_last && entry_index != '0) || node_row_we;
  assign row_waddr = {wr_buf_q, count_q[wr_buf_q][COUNT_W-2:ENTRY_W]};

  always_comb begin
    if (node_run) row_wdata = node_row;
    else if (info_symbol) row_wdata = staging_d;
    else row_wdata = staging_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_buf_q <= 1'b0;
      count_q  <= '0;
    end else if (cand_start_i) begin
      wr_buf_q          <= wr_buf_i;
      count_q[wr_buf_i] <= '0;
    end else if (node_run) begin
      count_q[wr_buf_q] <= count_q[wr_buf_q] + COUNT_W'(node_count);
    end else if (info_symbol) begin
      count_q[wr_buf_q] <= count_q[wr_buf_q] + COUNT_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (node_run) staging_q <= node_row;
    else if (info_symbol) staging_q <= staging_d;
  end

  // ==========================================================================
  // Node entries
  // ==========================================================================

  // A fast node at its end stands for the symbols that hold its information
  // bits, written up to one row per cycle from the current entry on. The
  // first entry names the node-start position as the source and every later
  // one the position itself, so that the traceback passes through the node
  // unchanged. The u bits of entry j start at element j * M + lo of the
  // node (lo = 1 for the first frozen position of an SPC node at M = 1).
  // The entry count and the first entry are registered in the first cycle
  // of the staging register, so that no path runs from its class and size
  // through the row arithmetic to the macro or to stage_path_taken_o.
  localparam int unsigned WINDOW_W = ROW_SYMBOLS * MMAX;
  localparam int unsigned WINDOW_PAD = WINDOW_W;
  localparam int unsigned WINDOW_SHIFT_W = $clog2(LANES + 2 * WINDOW_PAD);

  typedef logic [COUNT_W-1:0] count_t;

  logic                                      node_ready_q;
  logic                                      node_taken_q;
  count_t                                    node_entries;
  count_t                                    node_entries_q;
  logic   [         SYM_W-1:0]               node_first_symbol_q;
  logic   [          MMAX-1:0]               node_first_frozen_q;
  logic                                      node_skip_first_q;
  logic                                      node_rep_q;
  count_t                                    node_written_q;
  count_t                                    node_left;
  logic   [         ENTRY_W:0]               node_room;
  logic                                      node_final;
  logic   [         SYM_W-1:0]               node_first_symbol;
  logic   [          MMAX-1:0]               node_first_frozen;
  logic                                      node_skip_first;
  logic                                      node_rep;
  logic   [WINDOW_SHIFT_W-1:0]               node_offset;
  logic   [WINDOW_SHIFT_W-1:0]               node_shift;
  logic                                      node_row_full;
  logic                                      node_row_last;
  logic   [          LMAX-1:0][WINDOW_W-1:0] node_window;
  logic   [   ROW_SYMBOLS-1:0]               slot_in_node;
  logic   [   ROW_SYMBOLS-1:0]               slot_first;
  logic   [   NODE_SIZE_W-1:0]               node_symbols_log2;

  assign node_run = stage_valid_i && node_ready_q && !node_taken_q && !cand_start_i;

  // Entry count, first symbol and first frozen vector by class
  always_comb begin
    node_symbols_log2 = stage_i.size_log2 - NODE_SIZE_W'(m_log2_q);
    node_skip_first   = stage_i.kind == NODE_SPC && m_log2_q == '0;
    node_rep          = stage_i.kind == NODE_REP;
    node_first_symbol = SYM_W'(stage_i.base >> m_log2_q);
    node_first_frozen = '0;
    case (stage_i.kind)
      NODE_RATE1: node_entries = count_t'(1) << node_symbols_log2;
      NODE_SPC: begin
        node_entries = (count_t'(1) << node_symbols_log2) - count_t'(node_skip_first);
        node_first_symbol = node_first_symbol + SYM_W'(node_skip_first);
        node_first_frozen = node_skip_first ? '0 : MMAX'(1);
      end
      NODE_REP: begin
        node_entries      = count_t'(1);
        node_first_symbol = node_first_symbol + (SYM_W'(1) << node_symbols_log2) - SYM_W'(1);
        node_first_frozen = ~(MMAX'(1) << ((1 << m_log2_q) - 1));
      end
      default:    node_entries = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!node_ready_q) begin
      node_entries_q      <= node_entries;
      node_first_symbol_q <= node_first_symbol;
      node_first_frozen_q <= node_first_frozen;
      node_skip_first_q   <= node_skip_first;
      node_rep_q          <= node_rep;
    end
  end

  // Entries of this cycle
  always_comb begin
    node_left = node_entries_q - node_written_q;
    node_room = (ENTRY_W + 1)'(ROW_SYMBOLS) - (ENTRY_W + 1)'(entry_index);
    node_count = (count_t'(node_room) < node_left) ? node_room : (ENTRY_W + 1)'(node_left);
    node_final = count_t'(node_count) == node_left;
    node_row_full = (ENTRY_W + 1)'(entry_index) + node_count == (ENTRY_W + 1)'(ROW_SYMBOLS);
    node_row_last = stage_i.last && node_final && (entry_index != '0 || node_count != '0);
    node_row_we = node_run && (node_row_full || node_row_last);
    for (int r = 0; r < ROW_SYMBOLS; r++) begin
      slot_in_node[r] = ENTRY_W'(r) >= entry_index
                        && (ENTRY_W + 1)'(r) < (ENTRY_W + 1)'(entry_index) + node_count;
      slot_first[r] = node_written_q == '0 && ENTRY_W'(r) == entry_index;
    end
  end

  // The u bits of the row's slots, entry j at bits j * M of a window that
  // starts at element (written - index) * M + lo. The pad keeps the start
  // positive in the first row of a node.
  always_comb begin
    node_offset = WINDOW_SHIFT_W'(node_written_q) - WINDOW_SHIFT_W'(entry_index);
    node_shift = WINDOW_SHIFT_W'(WINDOW_PAD) + WINDOW_SHIFT_W'(node_skip_first_q)
                 + (node_offset << m_log2_q);
    for (int p = 0; p < LMAX; p++) begin
      logic [LANES+WINDOW_PAD-1:0] padded;
      padded         = {stage_i.u[p], WINDOW_PAD'(0)};
      node_window[p] = WINDOW_W'(padded >> node_shift);
    end
  end

  always_comb begin
    node_row = staging_q;
    for (int r = 0; r < ROW_SYMBOLS; r++) begin
      if (slot_in_node[r]) begin
        node_row[r].symbol = node_first_symbol_q + SYM_W'(node_written_q)
                             + SYM_W'(ENTRY_W'(r) - entry_index);
        node_row[r].frozen = (slot_first[r] ? node_first_frozen_q : '0) | beyond_m;
        for (int p = 0; p < LMAX; p++) begin
          node_row[r].source[p] = slot_first[r] ? stage_i.origin[p] : SLOT_W'(p);
          node_row[r].hyp[p]    = '0;
          for (int k = 0; k < MMAX; k++) begin
            if (k < (1 << m_log2_q)) node_row[r].hyp[p][k] = node_window[p][(r<<m_log2_q)+k];
          end
          if (node_rep_q) node_row[r].hyp[p] = HYP_W'(stage_i.u[p][0]) << ((1 << m_log2_q) - 1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_ready_q   <= 1'b0;
      node_taken_q   <= 1'b0;
      node_written_q <= '0;
    end else if (cand_start_i || !stage_valid_i) begin
      node_ready_q   <= 1'b0;
      node_taken_q   <= 1'b0;
      node_written_q <= '0;
    end else begin
      node_ready_q <= 1'b1;
      if (node_run) begin
        node_taken_q   <= node_final;
        node_written_q <= node_written_q + count_t'(node_count);
      end
    end
  end

  assign node_taken_o = node_run && node_final;

  surv_row_t           row_rdata;
  logic                row_re;
  logic      [ROW_W:0] row_raddr;

  cfy_ram_1r1w #(
      .WIDTH(SURV_ROW_W),
      .DEPTH(BUFFERS * ROWS)
  ) u_surv_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (row_we),
      .waddr_i(row_waddr),
      .wdata_i(row_wdata),
      .re_i   (row_re),
      .raddr_i(row_raddr),
      .rdata_o(row_rdata)
  );

  // ==========================================================================
  // Traceback
  // ==========================================================================

  typedef enum logic [1:0] {
    TB_IDLE,
    TB_TRACE,
    TB_DRAIN,
    TB_PACK
  } tb_state_e;

  tb_state_e               state_q;
  logic                    tb_buf_q;
  logic      [  ROW_W-1:0] read_row_q;
  logic      [    ROW_W:0] reads_left_q;
  logic      [    ROW_W:0] rows_q;
  logic      [ENTRY_W-1:0] last_entry_q;
  logic      [ SLOT_W-1:0] position_q;
  logic      [    K_W-1:0] payload_bits_q;

  logic                    trace_valid_q;
  logic      [  ROW_W-1:0] trace_row_q;
  logic                    trace_first_q;
  logic      [COUNT_W-1:0] start_count;
  logic      [  ROW_W-1:0] start_row;
  logic      [    ROW_W:0] start_rows;

  assign start_count = count_q[tb_buf_i];
  assign start_rows = (ROW_W + 1)'((start_count + COUNT_W'(ROW_SYMBOLS - 1)) >> ENTRY_W);
  assign start_row = ROW_W'((start_count - COUNT_W'(1)) >> ENTRY_W);

  // Rows are read from the last one down, one per cycle. The first read is
  // issued in the start cycle.
  assign row_re = (tb_start_i && start_count != '0) || (state_q == TB_TRACE && reads_left_q != '0);
  assign row_raddr = tb_start_i ? {tb_buf_i, start_row} : {tb_buf_q, read_row_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trace_valid_q  <= 1'b0;
      trace_first_q  <= 1'b0;
      reads_left_q   <= '0;
      rows_q         <= '0;
      tb_buf_q       <= 1'b0;
      payload_bits_q <= '0;
    end else begin
      trace_valid_q <= row_re;
      trace_first_q <= tb_start_i;
      if (tb_start_i) begin
        tb_buf_q       <= tb_buf_i;
        payload_bits_q <= tb_payload_bits_i;
        rows_q         <= start_rows;
        reads_left_q   <= (start_rows == '0) ? '0 : start_rows - (ROW_W + 1)'(1);
      end else if (row_re) begin
        reads_left_q <= reads_left_q - (ROW_W + 1)'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_re) trace_row_q <= tb_start_i ? start_row : read_row_q;
    if (tb_start_i) begin
      last_entry_q <= ENTRY_W'(start_count - COUNT_W'(1));
      read_row_q   <= start_row - ROW_W'(1);
    end else if (row_re) begin
      read_row_q <= read_row_q - ROW_W'(1);
    end
  end

  logic [ROW_SYMBOLS-1:0][HYP_W-1:0] traced_hyp;
  logic [ROW_SYMBOLS-1:0][ MMAX-1:0] traced_info;
  logic [     SLOT_W-1:0]            traced_position;

  always_comb begin
    logic [ SLOT_W-1:0] position;
    logic [ENTRY_W-1:0] limit;
    position = position_q;
    limit    = trace_first_q ? last_entry_q : LAST_ENTRY;
    for (int e = ROW_SYMBOLS - 1; e >= 0; e--) begin
      traced_hyp[e]  = '0;
      traced_info[e] = '0;
      if (ENTRY_W'(e) <= limit) begin
        traced_hyp[e]  = row_rdata[e].hyp[position];
        traced_info[e] = ~row_rdata[e].frozen;
        position       = row_rdata[e].source[position];
      end
    end
    traced_position = position;
  end

  always_ff @(posedge clk_i) begin
    if (tb_start_i) begin
      position_q <= tb_position_i;
    end else if (trace_valid_q) begin
      position_q <= traced_position;
    end
  end

  // ==========================================================================
  // Bit compaction
  // ==========================================================================

  logic                                       compact_valid_q;
  logic          [      ROW_W-1:0]            compact_row_q;
  logic          [ROW_SYMBOLS-1:0][HYP_W-1:0] compact_hyp_q;
  logic          [ROW_SYMBOLS-1:0][ MMAX-1:0] compact_info_q;
  decision_row_t                              compact_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compact_valid_q <= 1'b0;
    end else begin
      compact_valid_q <= trace_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (trace_valid_q) begin
      compact_row_q  <= trace_row_q;
      compact_hyp_q  <= traced_hyp;
      compact_info_q <= traced_info;
    end
  end

  // Information bits keep their order, so the decided symbols of a row become
  // a run of payload bits starting at bit 0.
  always_comb begin
    logic [ ROW_BITS-1:0] flat_bits;
    logic [ ROW_BITS-1:0] flat_info;
    logic [ROW_CNT_W-1:0] rank;
    flat_bits        = compact_hyp_q;
    flat_info        = compact_info_q;
    rank             = '0;
    compact_out.bits = '0;
    for (int i = 0; i < ROW_BITS; i++) begin
      if (flat_info[i]) begin
        compact_out.bits[rank[ROW_CNT_W-2:0]] = flat_bits[i];
        rank = rank + ROW_CNT_W'(1);
      end
    end
    compact_out.count = rank;
  end

  // Compacted row register, so the compaction tree does not reach the macro pins
  logic                      decision_we_q;
  logic          [ROW_W-1:0] decision_waddr_q;
  decision_row_t             decision_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_we_q <= 1'b0;
    end else begin
      decision_we_q <= compact_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (compact_valid_q) begin
      decision_waddr_q <= compact_row_q;
      decision_wdata_q <= compact_out;
    end
  end

  decision_row_t             decision_rdata;
  logic                      decision_re;
  logic          [ROW_W-1:0] decision_raddr;

  cfy_ram_1r1w #(
      .WIDTH(DECISION_ROW_W),
      .DEPTH(ROWS)
  ) u_decision_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (decision_we_q),
      .waddr_i(decision_waddr_q),
      .wdata_i(decision_wdata_q),
      .re_i   (decision_re),
      .raddr_i(decision_raddr),
      .rdata_o(decision_rdata)
  );

  // ==========================================================================
  // Payload packing
  // ==========================================================================

  logic [      ROW_W:0] pack_row_q;
  logic                 pack_valid_q;
  logic [ ACC_BITS-1:0] acc_q;
  logic [   FILL_W-1:0] fill_q;
  logic [      K_W-1:0] taken_q;
  logic [      K_W-1:0] beats_left_q;
  logic                 absorb_done;
  logic                 emit;
  logic [   FILL_W-1:0] fill_after_emit;
  logic [ROW_CNT_W-1:0] absorb_count;
  logic [ ROW_BITS-1:0] absorb_bits;
  logic [ ACC_BITS-1:0] acc_d;
  logic [      K_W-1:0] remaining;

  assign remaining = payload_bits_q - taken_q;
  assign absorb_done = (pack_row_q == rows_q && !pack_valid_q) || taken_q == payload_bits_q;
  assign decision_re = state_q == TB_PACK && pack_row_q != rows_q && taken_q != payload_bits_q
                       && fill_q < FILL_W'(AXI_DATA_W);
  assign decision_raddr = pack_row_q[ROW_W-1:0];

  assign beat_valid_o = state_q == TB_PACK && beats_left_q != '0
                        && (fill_q >= FILL_W'(AXI_DATA_W) || absorb_done);
  assign beat_data_o = acc_q[AXI_DATA_W-1:0];
  assign beat_last_o = beats_left_q == K_W'(1);
  assign emit = beat_valid_o && beat_ready_i;

  // A row is taken up to the payload length, so the CRC bits at the end of
  // the information bits are dropped
  always_comb begin
    absorb_count = decision_rdata.count;
    if (K_W'(absorb_count) > remaining) absorb_count = ROW_CNT_W'(remaining);
    absorb_bits = decision_rdata.bits & ~({ROW_BITS{1'b1}} << absorb_count);
    if (!pack_valid_q) begin
      absorb_count = '0;
      absorb_bits  = '0;
    end

    fill_after_emit = fill_q;
    acc_d           = acc_q;
    if (emit) begin
      fill_after_emit = (fill_q > FILL_W'(AXI_DATA_W)) ? fill_q - FILL_W'(AXI_DATA_W) : '0;
      acc_d           = acc_q >> AXI_DATA_W;
    end
    acc_d = acc_d | (ACC_BITS'(absorb_bits) << fill_after_emit);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_row_q   <= '0;
      pack_valid_q <= 1'b0;
      fill_q       <= '0;
      taken_q      <= '0;
      beats_left_q <= '0;
    end else if (tb_start_i) begin
      pack_row_q   <= '0;
      pack_valid_q <= 1'b0;
      fill_q       <= '0;
      taken_q      <= '0;
      beats_left_q <= K_W'((32'(tb_payload_bits_i) + AXI_DATA_W - 1) >> $clog2(AXI_DATA_W));
    end else begin
      pack_valid_q <= decision_re;
      if (decision_re) pack_row_q <= pack_row_q + 1'b1;
      fill_q  <= fill_after_emit + FILL_W'(absorb_count);
      taken_q <= taken_q + K_W'(absorb_count);
      if (emit) beats_left_q <= beats_left_q - K_W'(1);
    end
  end

  // Bits are ORed in, so the accumulator starts from zero
  always_ff @(posedge clk_i) begin
    if (tb_start_i) begin
      acc_q <= '0;
    end else begin
      acc_q <= acc_d;
    end
  end

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TB_IDLE;
    end else begin
      case (state_q)
        TB_IDLE: begin
          if (tb_start_i) state_q <= (start_count == '0) ? TB_DRAIN : TB_TRACE;
        end
        TB_TRACE: begin
          if (reads_left_q == '0) state_q <= TB_DRAIN;
        end
        // Packing waits until the last compacted row is written
        TB_DRAIN: begin
          if (!trace_valid_q && !compact_valid_q && !decision_we_q) state_q <= TB_PACK;
        end
        TB_PACK: begin
          if (emit && beat_last_o) state_q <= TB_IDLE;
          else if (beats_left_q == '0) state_q <= TB_IDLE;
        end
        default: state_q <= TB_IDLE;
      endcase
    end
  end

  assign tb_busy_o = state_q != TB_IDLE;

  logic unused_node;

  assign unused_node = ^{surv_info_i.node_end, stage_i.level, stage_i.active, stage_i.x};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ASSERT(a_start_when_idle, tb_start_i |-> state_q == TB_IDLE)
  `CFY_ASSERT(a_count_range, info_symbol |-> 32'(count_q[wr_buf_q]) < SYM_MAX)
  `CFY_ASSERT(a_fill_range, 32'(fill_q) < ACC_BITS)
  `CFY_ASSERT(a_no_trace_of_open_buffer,
              tb_start_i |-> !(tb_buf_i == wr_buf_q && (surv_valid_i || node_run)))
  `CFY_ASSERT_NEVER(a_node_beside_symbol, node_run && (info_symbol || frozen_last))
  `CFY_ASSERT(a_node_entries_fit, node_run |-> 32'(count_q[wr_buf_q]) + 32'(node_left) <= SYM_MAX)
  `CFY_ASSERT(a_node_taken_once, node_taken_o |=> !node_run)
  `CFY_ASSERT_STABLE_HS(a_beat_stable, beat_valid_o, beat_ready_i, {beat_data_o, beat_last_o})
  `CFY_ASSERT_KNOWN(a_ctrl_known, {tb_start_i, surv_valid_i, beat_valid_o})

endmodule
