// ============================================================================
// cfy_lpn_tb.sv : screening and pruning harness for the unit testbench
// ============================================================================

module cfy_lpn_tb
  import cfy_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           cand_start_i,
    input  logic [           L_LOG2_W-1:0] l_log2_i,
    input  logic [           M_LOG2_W-1:0] m_log2_i,
    input  logic [                Q_W-1:0] q_i,
    input  logic                           table_half_i,
    input  logic                           ftab_wr_valid_i,
    input  logic                           ftab_wr_half_i,
    input  logic [         FTAB_ROW_W-1:0] ftab_wr_addr_i,
    input  logic [         AXI_DATA_W-1:0] ftab_wr_data_i,
    input  logic                           sym_req_valid_i,
    input  logic [              SYM_W-1:0] sym_req_symbol_i,
    output logic [               MMAX-1:0] sym_frozen_o,
    output logic                           sym_all_frozen_o,
    input  logic                           cost_valid_i,
    input  logic [LMAX*HYP_MAX*COST_W-1:0] cost_i,
    input  logic [              SYM_W-1:0] cost_symbol_i,
    input  logic [               MMAX-1:0] cost_frozen_i,
    input  logic                           cost_all_frozen_i,
    input  logic                           cost_last_i,
    input  logic [        LMAX*SLOT_W-1:0] slot_of_pos_i,
    input  logic                           node_valid_i,
    input  logic [              SYM_W-1:0] node_symbol_i,
    input  logic [               MMAX-1:0] node_frozen_i,
    input  logic                           node_all_frozen_i,
    input  logic                           node_end_i,
    input  logic                           node_last_i,
    input  logic [          LMAX*PM_W-1:0] node_upd_cost_i,
    input  logic [      LMAX*2*COST_W-1:0] node_cost_i,
    output logic                           scr_valid_o,
    output logic                           surv_valid_o,
    output logic [               LMAX-1:0] surv_active_o,
    output logic [        LMAX*SLOT_W-1:0] surv_source_o,
    output logic [         LMAX*HYP_W-1:0] surv_hyp_o,
    output logic [              SYM_W-1:0] surv_symbol_o,
    output logic [               MMAX-1:0] surv_frozen_o,
    output logic                           surv_all_frozen_o,
    output logic                           surv_last_o,
    output logic                           surv_node_o,
    output logic                           surv_node_end_o,
    output logic [          LMAX*PM_W-1:0] pm_o,
    output logic [           OFFSET_W-1:0] offset_o,
    output logic [               LMAX-1:0] pos_active_o
);

  core_cfg_t                         cfg;
  sym_info_t                         cost_info;
  cost_t     [LMAX-1:0][HYP_MAX-1:0] scr_cost;
  logic      [LMAX-1:0][HYP_MAX-1:0] scr_hyp_valid;
  sym_info_t                         scr_info;
  survivor_t [LMAX-1:0]              surv;
  sym_info_t                         surv_info;
  pm_t       [LMAX-1:0]              pm;

  // Screening outputs and node steps are defined only with their valid, so
  // +scramble_side inverts them in every other cycle to show that cfy_lpn
  // ignores them there
  logic                              scramble_side;
  cost_t     [LMAX-1:0][HYP_MAX-1:0] lpn_cost;
  logic      [LMAX-1:0][HYP_MAX-1:0] lpn_hyp_valid;
  sym_info_t                         lpn_info;

  // Node look-up, checked by the decode-core benches
  logic        [LEVELS-1:0]          sym_node_fast;
  node_class_e [LEVELS-1:0]          sym_node_class;
  logic                              unused_node_lookup;

  assign unused_node_lookup = ^{sym_node_fast, sym_node_class};
  sym_info_t                         node_info;
  sym_info_t                         lpn_node_info;
  pm_t       [LMAX-1:0]              lpn_node_upd_cost;
  cost_t     [LMAX-1:0][        1:0] lpn_node_cost;

  initial scramble_side = $test$plusargs("scramble_side");

  assign lpn_cost          = (scramble_side && !scr_valid_o) ? ~scr_cost : scr_cost;
  assign lpn_hyp_valid     = (scramble_side && !scr_valid_o) ? ~scr_hyp_valid : scr_hyp_valid;
  assign lpn_info          = (scramble_side && !scr_valid_o) ? ~scr_info : scr_info;
  assign lpn_node_info     = (scramble_side && !node_valid_i) ? ~node_info : node_info;
  assign lpn_node_upd_cost = (scramble_side && !node_valid_i) ? ~node_upd_cost_i : node_upd_cost_i;
  assign lpn_node_cost     = (scramble_side && !node_valid_i) ? ~node_cost_i : node_cost_i;

  always_comb begin
    node_info            = '0;
    node_info.node       = 1'b1;
    node_info.node_end   = node_end_i;
    node_info.symbol     = node_symbol_i;
    node_info.frozen     = node_frozen_i;
    node_info.all_frozen = node_all_frozen_i;
    node_info.last       = node_last_i;
  end

  always_comb begin
    cfg            = '0;
    cfg.l_log2     = l_log2_i;
    cfg.m_log2     = m_log2_i;
    cfg.q          = q_i;
    cfg.table_half = table_half_i;
  end

  assign cost_info.symbol     = cost_symbol_i;
  assign cost_info.frozen     = cost_frozen_i;
  assign cost_info.all_frozen = cost_all_frozen_i;
  assign cost_info.last       = cost_last_i;
  assign cost_info.node       = 1'b0;
  assign cost_info.node_end   = 1'b0;

  cfy_mask u_mask (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cand_start_i    (cand_start_i),
      .cfg_i           (cfg),
      .ftab_wr_valid_i (ftab_wr_valid_i),
      .ftab_wr_half_i  (ftab_wr_half_i),
      .ftab_wr_addr_i  (ftab_wr_addr_i),
      .ftab_wr_data_i  (ftab_wr_data_i),
      .sym_req_valid_i (sym_req_valid_i),
      .sym_req_symbol_i(sym_req_symbol_i),
      .sym_frozen_o    (sym_frozen_o),
      .sym_all_frozen_o(sym_all_frozen_o),
      .sym_node_fast_o (sym_node_fast),
      .sym_node_class_o(sym_node_class),
      .cost_valid_i    (cost_valid_i),
      .cost_i          (cost_i),
      .cost_info_i     (cost_info),
      .slot_of_pos_i   (slot_of_pos_i),
      .pos_active_i    (pos_active_o),
      .scr_valid_o     (scr_valid_o),
      .scr_cost_o      (scr_cost),
      .scr_hyp_valid_o (scr_hyp_valid),
      .scr_info_o      (scr_info)
  );

  cfy_lpn u_lpn (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cand_start_i   (cand_start_i),
      .cfg_i          (cfg),
      .scr_valid_i    (scr_valid_o),
      .scr_cost_i     (lpn_cost),
      .scr_hyp_valid_i(lpn_hyp_valid),
      .scr_info_i     (lpn_info),
      .node_valid_i   (node_valid_i),
      .node_info_i    (lpn_node_info),
      .node_upd_cost_i(lpn_node_upd_cost),
      .node_cost_i    (lpn_node_cost),
      .pos_active_o   (pos_active_o),
      .surv_valid_o   (surv_valid_o),
      .surv_o         (surv),
      .surv_info_o    (surv_info),
      .pm_o           (pm),
      .offset_o       (offset_o)
  );

  for (genvar i = 0; i < LMAX; i++) begin : g_surv
    assign surv_active_o[i]                = surv[i].active;
    assign surv_source_o[i*SLOT_W+:SLOT_W] = surv[i].source;
    assign surv_hyp_o[i*HYP_W+:HYP_W]      = surv[i].hyp;
  end

  assign surv_symbol_o     = surv_info.symbol;
  assign surv_frozen_o     = surv_info.frozen;
  assign surv_all_frozen_o = surv_info.all_frozen;
  assign surv_last_o       = surv_info.last;
  assign surv_node_o       = surv_info.node;
  assign surv_node_end_o   = surv_info.node_end;
  assign pm_o              = pm;

endmodule
