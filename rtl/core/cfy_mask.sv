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
    input  logic      [           2:0]              ftab_wr_addr_i,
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

  localparam int unsigned BEATS = NMAX / AXI_DATA_W;
  localparam int unsigned GROUP_W = $clog2(NMAX / MMAX);
  localparam int unsigned IN_BEAT_W = $clog2(AXI_DATA_W / MMAX);

  logic      [        1:0][  BEATS-1:0][AXI_DATA_W-1:0] table_q;

  logic      [  POS_W-1:0]                              sym_base;
  logic      [GROUP_W-1:0]                              sym_group;
  logic      [   MMAX-1:0]                              sym_bits;
  logic      [   MMAX-1:0]                              sym_frozen_d;
  logic                                                 sym_all_frozen_d;
  logic      [   MMAX-1:0]                              sym_frozen_q;
  logic                                                 sym_all_frozen_q;

  logic      [   MMAX-1:0]                              symbol_bits;
  logic      [HYP_MAX-1:0]                              hyp_allowed;
  cost_t     [   LMAX-1:0][HYP_MAX-1:0]                 scr_cost_d;
  logic      [   LMAX-1:0][HYP_MAX-1:0]                 scr_hyp_valid_d;
  logic                                                 scr_valid_q;
  cost_t     [   LMAX-1:0][HYP_MAX-1:0]                 scr_cost_q;
  logic      [   LMAX-1:0][HYP_MAX-1:0]                 scr_hyp_valid_q;
  sym_info_t                                            scr_info_q;

  // ==========================================================================
  // Frozen-set tables
  // ==========================================================================

  // Table contents are data written before use and need no reset
  always_ff @(posedge clk_i) begin
    if (ftab_wr_valid_i) begin
      table_q[ftab_wr_half_i][ftab_wr_addr_i] <= ftab_wr_data_i;
    end
  end

  // ==========================================================================
  // Symbol look-up
  // ==========================================================================

  // Symbols are at most four bits wide and aligned, so one four-bit group is
  // read and the symbol's bits are picked from it
  assign sym_base = POS_W'(sym_req_symbol_i) << cfg_i.m_log2;
  assign sym_group = sym_base[POS_W-1:LOG2_MMAX];
  assign sym_bits  = table_q[cfg_i.table_half][sym_group[GROUP_W-1:IN_BEAT_W]]
                            [sym_group[IN_BEAT_W-1:0]*MMAX+:MMAX];

  always_comb begin
    case (cfg_i.m_log2)
      2'd0: begin
        sym_frozen_d     = MMAX'(sym_bits[sym_base[1:0]]);
        sym_all_frozen_d = sym_frozen_d[0];
      end
      2'd1: begin
        sym_frozen_d     = MMAX'(sym_base[1] ? sym_bits[3:2] : sym_bits[1:0]);
        sym_all_frozen_d = &sym_frozen_d[1:0];
      end
      default: begin
        sym_frozen_d     = sym_bits;
        sym_all_frozen_d = &sym_bits;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_frozen_q     <= '0;
      sym_all_frozen_q <= 1'b0;
    end else if (sym_req_valid_i) begin
      sym_frozen_q     <= sym_frozen_d;
      sym_all_frozen_q <= sym_all_frozen_d;
    end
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scr_valid_q <= 1'b0;
    end else begin
      scr_valid_q <= cost_valid_i && !cand_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cost_valid_i) begin
      scr_cost_q      <= scr_cost_d;
      scr_hyp_valid_q <= scr_hyp_valid_d;
      scr_info_q      <= cost_info_i;
    end
  end

  assign scr_valid_o     = scr_valid_q;
  assign scr_cost_o      = scr_cost_q;
  assign scr_hyp_valid_o = scr_hyp_valid_q;
  assign scr_info_o      = scr_info_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ELAB_ASSERT(g_beats_check, BEATS == 8, "cfy_mask: eight table beats expected")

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
