// ============================================================================
// core_mask_top.sv : frozen-set tables and node look-up under test
// ============================================================================

`include "cfy_assert.svh"

module core_mask_top
  import cfy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // configuration
    input logic [N_LOG2_W-1:0] n_log2_i,
    input logic [L_LOG2_W-1:0] l_log2_i,
    input logic [M_LOG2_W-1:0] m_log2_i,
    input logic [         3:0] fast_i,
    input logic                table_half_i,

    // frozen-set writes
    input logic                  ftab_wr_valid_i,
    input logic                  ftab_wr_half_i,
    input logic [FTAB_ROW_W-1:0] ftab_wr_addr_i,
    input logic [AXI_DATA_W-1:0] ftab_wr_data_i,

    // look-ups
    input  logic                   sym_req_valid_i,
    input  logic [ SYM_W-1:0]      sym_req_symbol_i,
    output logic [  MMAX-1:0]      sym_frozen_o,
    output logic                   sym_all_frozen_o,
    output logic [LEVELS-1:0]      sym_node_fast_o,
    output logic [LEVELS-1:0][2:0] sym_node_class_o
);

  core_cfg_t                             cfg;
  node_class_e [LEVELS-1:0]              node_class;
  cost_t       [  LMAX-1:0][HYP_MAX-1:0] scr_cost;
  logic        [  LMAX-1:0][HYP_MAX-1:0] scr_hyp_valid;
  sym_info_t                             scr_info;
  logic                                  scr_valid;
  logic        [  LMAX-1:0][ SLOT_W-1:0] slot_of_pos;

  always_comb begin
    cfg            = '0;
    cfg.n_log2     = n_log2_i;
    cfg.l_log2     = l_log2_i;
    cfg.m_log2     = m_log2_i;
    cfg.fast       = fast_kinds_t'(fast_i);
    cfg.table_half = table_half_i;
    for (int p = 0; p < LMAX; p++) begin
      slot_of_pos[p] = SLOT_W'(p);
    end
  end

  cfy_mask u_mask (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cand_start_i    (1'b0),
      .cfg_i           (cfg),
      .ftab_wr_valid_i (ftab_wr_valid_i),
      .ftab_wr_half_i  (ftab_wr_half_i),
      .ftab_wr_addr_i  (ftab_wr_addr_i),
      .ftab_wr_data_i  (ftab_wr_data_i),
      .sym_req_valid_i (sym_req_valid_i),
      .sym_req_symbol_i(sym_req_symbol_i),
      .sym_frozen_o    (sym_frozen_o),
      .sym_all_frozen_o(sym_all_frozen_o),
      .sym_node_fast_o (sym_node_fast_o),
      .sym_node_class_o(node_class),
      .cost_valid_i    (1'b0),
      .cost_i          ('0),
      .cost_info_i     ('0),
      .slot_of_pos_i   (slot_of_pos),
      .pos_active_i    (LMAX'(1)),
      .scr_valid_o     (scr_valid),
      .scr_cost_o      (scr_cost),
      .scr_hyp_valid_o (scr_hyp_valid),
      .scr_info_o      (scr_info)
  );

  for (genvar l = 0; l < LEVELS; l++) begin : g_class
    assign sym_node_class_o[l] = 3'(node_class[l]);
  end

  logic unused_screening;
  assign unused_screening = ^{scr_cost, scr_hyp_valid, scr_info, scr_valid};

endmodule
