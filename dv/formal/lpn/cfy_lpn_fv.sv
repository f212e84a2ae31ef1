// ============================================================================
// cfy_lpn_fv.sv : formal harness of cfy_lpn at 2^M = 4, L = 2
// ============================================================================

module cfy_lpn_fv
  import cfy_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 cand_start_i,
    input logic  [Q_W-1:0]      q_i,
    input logic                 scr_valid_i,
    input logic                 all_frozen_i,
    input cost_t [    1:0][3:0] cost_i,
    input logic  [    1:0][3:0] hyp_valid_i,
    input logic                 node_valid_i,
    input logic                 node_all_frozen_i,
    input cost_t [    1:0][1:0] node_cost_i,
    input pm_t   [    1:0]      node_upd_cost_i
);

  localparam int unsigned POS = 2;
  localparam int unsigned HYP = 4;

  core_cfg_t                             cfg;
  cost_t     [    LMAX-1:0][HYP_MAX-1:0] scr_cost;
  logic      [    LMAX-1:0][HYP_MAX-1:0] scr_hyp_valid;
  sym_info_t                             scr_info;
  sym_info_t                             node_info;
  cost_t     [    LMAX-1:0][        1:0] node_cost;
  pm_t       [    LMAX-1:0]              node_upd_cost;
  logic      [    LMAX-1:0]              pos_active;
  logic                                  surv_valid;
  survivor_t [    LMAX-1:0]              surv;
  sym_info_t                             surv_info;
  pm_t       [    LMAX-1:0]              pm;
  logic      [OFFSET_W-1:0]              offset;

  // Harness state starts from its initial values, the design from reset
  logic                                  first_q = 1'b1;
  logic      [     Q_W-1:0]              q_q = '0;
  logic                                  busy_q = 1'b0;
  logic                                  started_q = 1'b0;

  // ==========================================================================
  // Design under proof
  // ==========================================================================

  always_comb begin
    cfg        = '0;
    cfg.l_log2 = 2'd1;
    cfg.m_log2 = 2'd1;
    cfg.q      = q_i;
  end

  always_comb begin
    scr_cost      = '0;
    scr_hyp_valid = '0;
    for (int p = 0; p < POS; p++) begin
      for (int h = 0; h < HYP; h++) begin
        scr_cost[p][h]      = cost_i[p][h];
        scr_hyp_valid[p][h] = hyp_valid_i[p][h];
      end
    end
    scr_info            = '0;
    scr_info.all_frozen = all_frozen_i;
    scr_info.frozen     = all_frozen_i ? 4'b0011 : 4'b0000;
  end

  // Node steps at M = 2: all-frozen updates and one-bit decisions
  always_comb begin
    node_cost     = '0;
    node_upd_cost = '0;
    for (int p = 0; p < POS; p++) begin
      node_cost[p]     = node_cost_i[p];
      node_upd_cost[p] = node_upd_cost_i[p];
    end
    node_info            = '0;
    node_info.node       = 1'b1;
    node_info.all_frozen = node_all_frozen_i;
    node_info.frozen     = node_all_frozen_i ? 4'b1111 : 4'b1110;
  end

  cfy_lpn u_lpn (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cand_start_i   (cand_start_i),
      .cfg_i          (cfg),
      .scr_valid_i    (scr_valid_i),
      .scr_cost_i     (scr_cost),
      .scr_hyp_valid_i(scr_hyp_valid),
      .scr_info_i     (scr_info),
      .node_valid_i   (node_valid_i),
      .node_info_i    (node_info),
      .node_upd_cost_i(node_upd_cost),
      .node_cost_i    (node_cost),
      .pos_active_o   (pos_active),
      .surv_valid_o   (surv_valid),
      .surv_o         (surv),
      .surv_info_o    (surv_info),
      .pm_o           (pm),
      .offset_o       (offset)
  );

  // ==========================================================================
  // Input contract
  // ==========================================================================

  // A symbol with an information bit or a node decision holds the network
  // until its survivors are released, and the next input may arrive in that
  // cycle. Inputs arrive only after a candidate start, which loads the
  // configuration, and a node step never meets a symbol.
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    q_q     <= q_i;
    if (rst_ni && cand_start_i) begin
      started_q <= 1'b1;
    end
    if (!rst_ni || cand_start_i) begin
      busy_q <= 1'b0;
    end else if ((scr_valid_i && !all_frozen_i) || (node_valid_i && !node_all_frozen_i)) begin
      busy_q <= 1'b1;
    end else if (surv_valid) begin
      busy_q <= 1'b0;
    end
  end

  always_comb begin
    assume (rst_ni == !first_q);
    assume (q_i >= Q_W'(1) && q_i <= Q_W'(HYP));
    assume (first_q || q_i == q_q);
    assume (!((scr_valid_i || node_valid_i) && busy_q && !surv_valid));
    assume (!((scr_valid_i || node_valid_i) && cand_start_i));
    assume (!(scr_valid_i && node_valid_i));
    assume (!node_valid_i || started_q);
    assume (!scr_valid_i || started_q);
    for (int p = 0; p < POS; p++) begin
      for (int h = 0; h < HYP; h++) begin
        assume (cost_i[p][h] <= cost_t'(508));
        if (!pos_active[p] || (all_frozen_i && h != 0)) begin
          assume (!hyp_valid_i[p][h]);
        end
      end
      // h = 0 sets no bit, so it is allowed at every active position
      if (pos_active[p]) begin
        assume (hyp_valid_i[p][0]);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  cfy_lpn_chk #(
      .POS(POS),
      .HYP(HYP)
  ) u_chk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cand_start_i     (cand_start_i),
      .l_log2_i         (cfg.l_log2),
      .m_log2_i         (cfg.m_log2),
      .q_i              (cfg.q),
      .scr_valid_i      (scr_valid_i),
      .scr_cost_i       (scr_cost),
      .scr_hyp_valid_i  (scr_hyp_valid),
      .scr_all_frozen_i (scr_info.all_frozen),
      .node_valid_i     (node_valid_i),
      .node_all_frozen_i(node_all_frozen_i),
      .node_cost_i      (node_cost),
      .node_upd_cost_i  (node_upd_cost),
      .pos_active_o     (pos_active),
      .surv_valid_o     (surv_valid),
      .surv_o           (surv),
      .pm_o             (pm),
      .offset_o         (offset)
  );

endmodule
