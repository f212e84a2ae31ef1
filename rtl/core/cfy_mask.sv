// ============================================================================
// cfy_mask.sv : frozen-set tables, symbol look-up and screening
// ============================================================================

`include "cfy_assert.svh"

module cfy_mask
  import cfy_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    cand_start_i,
    // Only the symbol size and the table half of the configuration are used
    // verilator lint_off UNUSEDSIGNAL
    input  core_cfg_t                               cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    // frozen-set writes
    input  logic                                    ftab_wr_valid_i,
    input  logic                                    ftab_wr_half_i,
    input  logic      [FTAB_ROW_W-1:0]              ftab_wr_addr_i,
    input  logic      [AXI_DATA_W-1:0]              ftab_wr_data_i,
    // symbol look-up
    input  logic                                    sym_req_valid_i,
    input  logic      [     SYM_W-1:0]              sym_req_symbol_i,
    output logic      [      MMAX-1:0]              sym_frozen_o,
    output logic                                    sym_all_frozen_o,
    // costs by slot
    input  logic                                    cost_valid_i,
    input  cost_t     [      LMAX-1:0][HYP_MAX-1:0] cost_i,
    input  sym_info_t                               cost_info_i,
    input  logic      [      LMAX-1:0][ SLOT_W-1:0] slot_of_pos_i,
    input  logic      [      LMAX-1:0]              pos_active_i,
    // screened costs by position
    output logic                                    scr_valid_o,
    output cost_t     [      LMAX-1:0][HYP_MAX-1:0] scr_cost_o,
    output logic      [      LMAX-1:0][HYP_MAX-1:0] scr_hyp_valid_o,
    output sym_info_t                               scr_info_o
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned BEATS = FROZEN_BEATS_MAX;

  logic  [ HALVES-1:0][  BEATS-1:0][AXI_DATA_W-1:0] table_q;

  logic  [ HALVES-1:0]                              sym_bits_m1;
  logic  [ HALVES-1:0][        1:0]                 sym_bits_m2;
  logic  [ HALVES-1:0][   MMAX-1:0]                 sym_bits_m4;
  logic  [   MMAX-1:0]                              sym_frozen_d;
  logic                                             sym_all_frozen_d;
  logic  [   MMAX-1:0]                              sym_frozen_q;
  logic                                             sym_all_frozen_q;

  logic  [   MMAX-1:0]                              symbol_bits;
  logic  [HYP_MAX-1:0]                              hyp_allowed;
  cost_t [   LMAX-1:0][HYP_MAX-1:0]                 scr_cost_d;
  logic  [   LMAX-1:0][HYP_MAX-1:0]                 scr_hyp_valid_d;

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
  // the select. The configuration arrives late from cfy_seq, so it only picks
  // among the results.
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
    case (cfg_i.m_log2)
      2'd0: begin
        sym_frozen_d     = MMAX'(sym_bits_m1[cfg_i.table_half]);
        sym_all_frozen_d = sym_bits_m1[cfg_i.table_half];
      end
      2'd1: begin
        sym_frozen_d     = MMAX'(sym_bits_m2[cfg_i.table_half]);
        sym_all_frozen_d = &sym_bits_m2[cfg_i.table_half];
      end
      default: begin
        sym_frozen_d     = sym_bits_m4[cfg_i.table_half];
        sym_all_frozen_d = &sym_bits_m4[cfg_i.table_half];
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
  // Mask bits and screening
  // ==========================================================================

  always_comb begin
    case (cfg_i.m_log2)
      2'd0:    symbol_bits = 4'b0001;
      2'd1:    symbol_bits = 4'b0011;
      default: symbol_bits = 4'b1111;
    endcase
  end

  // A hypothesis is allowed when it sets no frozen bit and fits the symbol
  always_comb begin
    for (int h = 0; h < HYP_MAX; h++) begin
      if (cost_info_i.all_frozen) begin
        hyp_allowed[h] = h == 0;
      end else begin
        hyp_allowed[h] = ((HYP_W'(h) & ~symbol_bits) == '0)
                         && ((HYP_W'(h) & cost_info_i.frozen) == '0);
      end
    end
  end

  // Slots map to positions through the slot table
  always_comb begin
    for (int p = 0; p < LMAX; p++) begin
      scr_cost_d[p]      = cost_i[slot_of_pos_i[p]];
      scr_hyp_valid_d[p] = hyp_allowed & {HYP_MAX{pos_active_i[p]}};
    end
  end

  // Screening has no register of its own. It lands in the same cycle as the
  // first ranking step of cfy_lpn, which registers the result.
  assign scr_valid_o     = cost_valid_i && !cand_start_i;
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
      cost_valid_i |-> cost_info_i.all_frozen == ((cost_info_i.frozen & symbol_bits) == symbol_bits))
  `CFY_ASSERT(a_frozen_in_symbol, cost_valid_i |-> (cost_info_i.frozen & ~symbol_bits) == '0)
  `CFY_ASSERT(a_pos0_active, cost_valid_i |-> pos_active_i[0])
  `CFY_ASSERT_KNOWN(a_known_scr_valid, scr_valid_o)
  `CFY_ASSERT_KNOWN(a_known_sym, sym_all_frozen_o)

  for (genvar i = 0; i < LMAX; i++) begin : g_chk_slots
    for (genvar j = i + 1; j < LMAX; j++) begin : g_pair
      `CFY_ASSERT(a_slot_permutation, cost_valid_i |-> slot_of_pos_i[i] != slot_of_pos_i[j])
    end
  end

endmodule
