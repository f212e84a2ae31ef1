// ============================================================================
// cfy_mask.sv : frozen-set tables, symbol and node look-ups, screening
// ============================================================================

`include "cfy_assert.svh"

module cfy_mask
  import cfy_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // read by the assertions only
    input  logic                                      cand_start_i,
    // Only the code, list and symbol sizes, the fast kinds and the table
    // half of the configuration are used
    // verilator lint_off UNUSEDSIGNAL
    input  core_cfg_t                                 cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    // frozen-set writes
    input  logic                                      ftab_wr_valid_i,
    input  logic                                      ftab_wr_half_i,
    input  logic        [FTAB_ROW_W-1:0]              ftab_wr_addr_i,
    input  logic        [AXI_DATA_W-1:0]              ftab_wr_data_i,
    // symbol look-up
    input  logic                                      sym_req_valid_i,
    input  logic        [     SYM_W-1:0]              sym_req_symbol_i,
    output logic        [      MMAX-1:0]              sym_frozen_o,
    output logic                                      sym_all_frozen_o,
    // node look-up, by level
    output logic        [    LEVELS-1:0]              sym_node_fast_o,
    output node_class_e [    LEVELS-1:0]              sym_node_class_o,
    // costs by slot
    input  logic                                      cost_valid_i,
    input  cost_t       [      LMAX-1:0][HYP_MAX-1:0] cost_i,
    input  sym_info_t                                 cost_info_i,
    input  logic        [      LMAX-1:0][ SLOT_W-1:0] slot_of_pos_i,
    // position flags, read by the assertions only
    // verilator lint_off UNUSEDSIGNAL
    input  logic        [      LMAX-1:0]              pos_active_i,
    // verilator lint_on UNUSEDSIGNAL
    // screened costs by position
    output logic                                      scr_valid_o,
    output cost_t       [      LMAX-1:0][HYP_MAX-1:0] scr_cost_o,
    output logic        [      LMAX-1:0][HYP_MAX-1:0] scr_hyp_valid_o,
    output sym_info_t                                 scr_info_o
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned BEATS = FROZEN_BEATS_MAX;

  logic  [  HALVES-1:0][  BEATS-1:0][AXI_DATA_W-1:0] table_q;

  logic  [  HALVES-1:0]                              sym_bits_m1;
  logic  [  HALVES-1:0][        1:0]                 sym_bits_m2;
  logic  [  HALVES-1:0][   MMAX-1:0]                 sym_bits_m4;
  logic  [    MMAX-1:0]                              sym_frozen_d;
  logic                                              sym_all_frozen_d;
  logic  [    MMAX-1:0]                              sym_frozen_q;
  logic                                              sym_all_frozen_q;

  logic  [N_LOG2_W-1:0]                              n_log2_q;
  logic  [M_LOG2_W-1:0]                              m_log2_q;
  logic                                              table_half_q;
  logic  [    MMAX-1:0]                              symbol_bits_q;
  logic  [ HYP_MAX-1:0]                              hyp_allowed;
  cost_t [    LMAX-1:0][HYP_MAX-1:0]                 scr_cost_d;
  logic  [    LMAX-1:0][HYP_MAX-1:0]                 scr_hyp_valid_d;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  // The configuration is fixed from candidate start and comes from cfy_seq
  // through its start select, so the look-ups and screening take it from
  // registers of their own. Loaded every cycle, they hold the configuration
  // of the candidate from the cycle after its start, many cycles before the
  // first look-up or cost.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n_log2_q      <= N_LOG2_W'(LOG2_NMIN);
      m_log2_q      <= '0;
      table_half_q  <= 1'b0;
      symbol_bits_q <= MMAX'(1);
    end else begin
      n_log2_q     <= cfg_i.n_log2;
      m_log2_q     <= cfg_i.m_log2;
      table_half_q <= cfg_i.table_half;
      case (cfg_i.m_log2)
        2'd0:    symbol_bits_q <= 4'b0001;
        2'd1:    symbol_bits_q <= 4'b0011;
        default: symbol_bits_q <= 4'b1111;
      endcase
    end
  end

  // ==========================================================================
  // Frozen-set tables
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (ftab_wr_valid_i) begin
      table_q[ftab_wr_half_i][ftab_wr_addr_i] <= ftab_wr_data_i;
    end
  end

  // ==========================================================================
  // Symbol look-up
  // ==========================================================================

  // Each symbol size reads both table halves with the symbol index alone as
  // the select, and the configuration registers pick among the results
  always_comb begin
    logic [HALVES-1:0][     NMAX-1:0]           flat;
    logic [HALVES-1:0][   NMAX/2-1:0][     1:0] flat_pairs;
    logic [HALVES-1:0][NMAX/MMAX-1:0][MMAX-1:0] flat_groups;
    flat        = table_q;
    flat_pairs  = table_q;
    flat_groups = table_q;
    for (int half = 0; half < HALVES; half++) begin
      sym_bits_m1[half] = flat[half][sym_req_symbol_i];
      sym_bits_m2[half] = flat_pairs[half][sym_req_symbol_i[SYM_W-2:0]];
      sym_bits_m4[half] = flat_groups[half][sym_req_symbol_i[SYM_W-3:0]];
    end
  end

  always_comb begin
    case (m_log2_q)
      2'd0: begin
        sym_frozen_d     = MMAX'(sym_bits_m1[table_half_q]);
        sym_all_frozen_d = sym_bits_m1[table_half_q];
      end
      2'd1: begin
        sym_frozen_d     = MMAX'(sym_bits_m2[table_half_q]);
        sym_all_frozen_d = &sym_bits_m2[table_half_q];
      end
      default: begin
        sym_frozen_d     = sym_bits_m4[table_half_q];
        sym_all_frozen_d = &sym_bits_m4[table_half_q];
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_all_frozen_q <= 1'b0;
    end else if (sym_req_valid_i) begin
      sym_all_frozen_q <= sym_all_frozen_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sym_req_valid_i) sym_frozen_q <= sym_frozen_d;
  end

  assign sym_frozen_o     = sym_frozen_q;
  assign sym_all_frozen_o = sym_all_frozen_q;

  // ==========================================================================
  // Node classes
  // ==========================================================================

  // Every aligned node of 2 to NMAX/2 positions is classed per table half.
  // Nodes that fit a table row are classed from the row as it is written,
  // wider ones from the classes of their rows.
  localparam int unsigned NODE_SIZES = LOG2_NMAX - 1;
  localparam int unsigned ROW_LOG2 = $clog2(AXI_DATA_W);
  localparam int unsigned ROW_SIZES = (ROW_LOG2 < NODE_SIZES) ? ROW_LOG2 : NODE_SIZES;
  localparam int unsigned ROW_NODES = NMAX - (NMAX >> ROW_SIZES);
  localparam int unsigned ROWS = NMAX >> ROW_SIZES;

  // A node is rate-0 or rate-1 when both halves are, REP when the left half
  // is rate-0 and the right half REP, and SPC when the left half is SPC and
  // the right half rate-1
  typedef struct packed {
    logic rate0;
    logic rate1;
    logic rep;
    logic spc;
  } node_flags_t;

  // First entry of the nodes of 2^size_log2 positions in the class table
  function automatic int unsigned node_base(input int unsigned size_log2);
    return NMAX - (NMAX >> (size_log2 - 1));
  endfunction

  // A node of two positions with only its first frozen is both REP and SPC,
  // and is classed REP
  function automatic node_class_e class_of(input node_flags_t flags);
    node_class_e node_class;
    node_class = NODE_MIXED;
    if (flags.rate0) begin
      node_class = NODE_RATE0;
    end else if (flags.rate1) begin
      node_class = NODE_RATE1;
    end else if (flags.rep) begin
      node_class = NODE_REP;
    end else if (flags.spc) begin
      node_class = NODE_SPC;
    end
    return node_class;
  endfunction

  function automatic node_flags_t flags_of(input node_class_e node_class);
    node_flags_t flags;
    flags.rate0 = (node_class == NODE_RATE0);
    flags.rate1 = (node_class == NODE_RATE1);
    flags.rep   = (node_class == NODE_REP);
    flags.spc   = (node_class == NODE_SPC);
    return flags;
  endfunction

  // Classes of the row being written
  node_flags_t [ROW_SIZES:0][AXI_DATA_W-1:0] row_flags;

  always_comb begin
    row_flags = '0;
    for (int i = 0; i < AXI_DATA_W; i++) begin
      row_flags[0][i].rate0 = ftab_wr_data_i[i];
      row_flags[0][i].rate1 = !ftab_wr_data_i[i];
      row_flags[0][i].rep   = !ftab_wr_data_i[i];
      row_flags[0][i].spc   = ftab_wr_data_i[i];
    end
    for (int v = 1; v <= ROW_SIZES; v++) begin
      for (int i = 0; i < (AXI_DATA_W >> v); i++) begin
        row_flags[v][i].rate0 = row_flags[v-1][2*i].rate0 && row_flags[v-1][2*i+1].rate0;
        row_flags[v][i].rate1 = row_flags[v-1][2*i].rate1 && row_flags[v-1][2*i+1].rate1;
        row_flags[v][i].rep   = row_flags[v-1][2*i].rate0 && row_flags[v-1][2*i+1].rep;
        row_flags[v][i].spc   = row_flags[v-1][2*i].spc && row_flags[v-1][2*i+1].rate1;
      end
    end
  end

  // Class table, nodes of 2 to 2^ROW_SIZES positions
  node_class_e [HALVES-1:0][ROW_NODES-1:0] class_q;

  always_ff @(posedge clk_i) begin
    if (ftab_wr_valid_i) begin
      for (int v = 1; v <= ROW_SIZES; v++) begin
        for (int i = 0; i < (AXI_DATA_W >> v); i++) begin
          class_q[ftab_wr_half_i][node_base(v)+(32'(ftab_wr_addr_i)<<(ROW_LOG2-v))+i] <=
              class_of(row_flags[v][i]);
        end
      end
    end
  end

  // Nodes wider than a row
  node_flags_t [HALVES-1:0][NODE_SIZES:ROW_SIZES][ROWS-1:0] wide_flags;

  always_comb begin
    wide_flags = '0;
    for (int half = 0; half < HALVES; half++) begin
      for (int r = 0; r < ROWS; r++) begin
        wide_flags[half][ROW_SIZES][r] = flags_of(class_q[half][node_base(ROW_SIZES)+r]);
      end
      for (int v = ROW_SIZES + 1; v <= NODE_SIZES; v++) begin
        for (int i = 0; i < (NMAX >> v); i++) begin
          wide_flags[half][v][i].rate0 = wide_flags[half][v-1][2*i].rate0 &&
                                         wide_flags[half][v-1][2*i+1].rate0;
          wide_flags[half][v][i].rate1 = wide_flags[half][v-1][2*i].rate1 &&
                                         wide_flags[half][v-1][2*i+1].rate1;
          wide_flags[half][v][i].rep   = wide_flags[half][v-1][2*i].rate0 &&
                                         wide_flags[half][v-1][2*i+1].rep;
          wide_flags[half][v][i].spc   = wide_flags[half][v-1][2*i].spc &&
                                         wide_flags[half][v-1][2*i+1].rate1;
        end
      end
    end
  end

  // ==========================================================================
  // Node look-up
  // ==========================================================================

  // The fit of every node size is decoded into registers beside the
  // configuration, which keeps the decode out of the look-up. Rate-0 and REP
  // nodes that end the codeword have their own fit.
  typedef struct packed {
    logic rate0;
    logic rate1;
    logic rep;
    logic spc;
  } node_fit_t;

  // Least log2 Nv of a rate-1 or SPC node that beats the walk, by log2 L
  // and log2 M. The column of log2 M = 3 is never configured.
  localparam int unsigned LIST_SIZES = 1 << L_LOG2_W;
  localparam int unsigned SYMBOL_SIZES = 1 << M_LOG2_W;
  localparam int unsigned LEAST_W = 3;
  localparam logic [LIST_SIZES-1:0][SYMBOL_SIZES-1:0][LEAST_W-1:0] SPLIT_LEAST_LOG2 = {
    {3'd7, 3'd5, 3'd4, 3'd3},
    {3'd7, 3'd4, 3'd3, 3'd3},
    {3'd7, 3'd4, 3'd3, 3'd2},
    {3'd7, 3'd4, 3'd3, 3'd2}
  };

  node_fit_t [NODE_SIZES:1] fit_q;
  node_fit_t [NODE_SIZES:1] fit_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_q     <= '0;
      fit_end_q <= '0;
    end else begin
      for (int v = 1; v <= NODE_SIZES; v++) begin
        logic exists;
        logic narrow;
        logic least;
        logic rep_least;
        logic end_least;
        // 2M to N/2 positions
        exists = (v >= 32'(cfg_i.m_log2) + 1) && (v + 1 <= 32'(cfg_i.n_log2));
        // one op of one list position's lanes, and at most one level-1 row
        // for the two levels next to the root
        narrow = (v <= LANE_IDX_W - 32'(cfg_i.l_log2)) &&
                 (v + 2 < 32'(cfg_i.n_log2) || v <= L1_LANE_LOG2);
        least = (v >= 32'(SPLIT_LEAST_LOG2[cfg_i.l_log2][cfg_i.m_log2]));
        rep_least = (v >= 32'(cfg_i.m_log2) + 2);
        end_least = (v >= 32'(cfg_i.m_log2) + 3);
        fit_q[v].rate0     <= exists && cfg_i.fast.rate0;
        fit_q[v].rep       <= exists && rep_least && cfg_i.fast.rep;
        fit_q[v].rate1     <= exists && narrow && least && cfg_i.fast.rate1;
        fit_q[v].spc       <= exists && narrow && least && cfg_i.fast.spc;
        fit_end_q[v].rate0 <= exists && end_least && cfg_i.fast.rate0;
        fit_end_q[v].rep   <= exists && end_least && cfg_i.fast.rep;
        fit_end_q[v].rate1 <= exists && narrow && least && cfg_i.fast.rate1;
        fit_end_q[v].spc   <= exists && narrow && least && cfg_i.fast.spc;
      end
    end
  end

  // Class and fit of the node of each size that starts at the symbol
  logic        [   POS_W-1:0] node_first;
  node_class_e [NODE_SIZES:1] size_class;
  logic        [NODE_SIZES:1] size_fast;

  assign node_first = POS_W'(sym_req_symbol_i) << m_log2_q;

  always_comb begin
    for (int v = 1; v <= NODE_SIZES; v++) begin
      logic      [POS_W-1:0] index;
      logic                  aligned;
      logic                  ends;
      node_fit_t             fit;
      index   = node_first >> v;
      aligned = (node_first & POS_W'((1 << v) - 1)) == '0;
      ends    = (32'(index) + 1) << v == 32'(1) << n_log2_q;
      fit     = ends ? fit_end_q[v] : fit_q[v];
      if (v <= ROW_SIZES) begin
        size_class[v] = class_q[table_half_q][node_base(v)+32'(index)];
      end else begin
        size_class[v] = class_of(wide_flags[table_half_q][v][index]);
      end
      case (size_class[v])
        NODE_RATE0: size_fast[v] = aligned && fit.rate0;
        NODE_RATE1: size_fast[v] = aligned && fit.rate1;
        NODE_REP:   size_fast[v] = aligned && fit.rep;
        NODE_SPC:   size_fast[v] = aligned && fit.spc;
        default:    size_fast[v] = 1'b0;
      endcase
    end
  end

  // By level, the node of level l having N / 2^l positions
  logic        [LEVELS-1:0] node_fast_d;
  node_class_e [LEVELS-1:0] node_class_d;
  logic        [LEVELS-1:0] node_fast_q;
  node_class_e [LEVELS-1:0] node_class_q;

  always_comb begin
    node_fast_d  = '0;
    node_class_d = {LEVELS{NODE_MIXED}};
    for (int l = 1; l < LEVELS; l++) begin
      for (int v = 1; v <= NODE_SIZES; v++) begin
        if (32'(n_log2_q) == l + v && size_fast[v]) begin
          node_fast_d[l]  = 1'b1;
          node_class_d[l] = size_class[v];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_fast_q  <= '0;
      node_class_q <= {LEVELS{NODE_MIXED}};
    end else if (sym_req_valid_i) begin
      node_fast_q  <= node_fast_d;
      node_class_q <= node_class_d;
    end
  end

  assign sym_node_fast_o  = node_fast_q;
  assign sym_node_class_o = node_class_q;

  // ==========================================================================
  // Mask bits and screening
  // ==========================================================================

  // A hypothesis is allowed when it sets no frozen bit and fits the symbol
  always_comb begin
    for (int h = 0; h < HYP_MAX; h++) begin
      if (cost_info_i.all_frozen) begin
        hyp_allowed[h] = h == 0;
      end else begin
        hyp_allowed[h] = ((HYP_W'(h) & ~symbol_bits_q) == '0)
                         && ((HYP_W'(h) & cost_info_i.frozen) == '0);
      end
    end
  end

  // Slots map to positions through the slot table. The flags are the same
  // for every position, because cfy_lpn drops inactive positions itself from
  // its list state. Taken from pos_active_i, they would start in the merged
  // list of cfy_lpn in a release cycle and end in its rank registers.
  always_comb begin
    for (int p = 0; p < LMAX; p++) begin
      scr_cost_d[p]      = cost_i[slot_of_pos_i[p]];
      scr_hyp_valid_d[p] = hyp_allowed;
    end
  end

  // Screening has no register of its own. It lands in the same cycle as the
  // first ranking step of cfy_lpn, which registers the result. Costs never
  // arrive at candidate start, so the start does not gate the valid.
  assign scr_valid_o     = cost_valid_i;
  assign scr_cost_o      = scr_cost_d;
  assign scr_hyp_valid_o = scr_hyp_valid_d;
  assign scr_info_o      = cost_info_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ELAB_ASSERT(g_beats_check, BEATS * AXI_DATA_W == NMAX,
                   "cfy_mask: table rows must hold NMAX bits")

  `CFY_ASSERT_NEVER(a_cost_at_start, cost_valid_i && cand_start_i)
  `CFY_ASSERT(a_cfg_m, sym_req_valid_i || cost_valid_i |-> cfg_i.m_log2 <= 2'd2)
  `CFY_ASSERT(
      a_all_frozen_info,
      cost_valid_i |-> cost_info_i.all_frozen == ((cost_info_i.frozen & symbol_bits_q) == symbol_bits_q))
  `CFY_ASSERT(a_frozen_in_symbol, cost_valid_i |-> (cost_info_i.frozen & ~symbol_bits_q) == '0)
  `CFY_ASSERT(a_pos0_active, cost_valid_i |-> pos_active_i[0])
  `CFY_ASSERT_KNOWN(a_known_scr_valid, scr_valid_o)
  `CFY_ASSERT_KNOWN(a_known_sym, sym_all_frozen_o)
  `CFY_ASSERT_KNOWN(a_known_node, sym_node_fast_o)
  `CFY_ASSERT(
      a_cfg_current,
      sym_req_valid_i || cost_valid_i |-> n_log2_q == cfg_i.n_log2 && m_log2_q == cfg_i.m_log2 && table_half_q == cfg_i.table_half)
  `CFY_ASSERT_NEVER(a_node_root, sym_node_fast_o[0])

  for (genvar l = 0; l < LEVELS; l++) begin : g_chk_levels
    `CFY_ASSERT(a_node_class, sym_node_fast_o[l] == (sym_node_class_o[l] != NODE_MIXED))
  end

  for (genvar i = 0; i < LMAX; i++) begin : g_chk_slots
    for (genvar j = i + 1; j < LMAX; j++) begin : g_pair
      `CFY_ASSERT(a_slot_permutation, cost_valid_i |-> slot_of_pos_i[i] != slot_of_pos_i[j])
    end
  end

endmodule
