// ============================================================================
// cfy_seq.sv : job sequencer and stage scheduler
// ============================================================================

`include "cfy_assert.svh"

module cfy_seq
  import cfy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // tokens
    input  logic                     bank_valid_i,
    output logic                     bank_ready_o,
    input  bank_token_t              bank_i,
    input  logic                     table_valid_i,
    output logic                     table_ready_o,
    input  table_token_t             table_i,
    output logic                     table_release_o,
    output logic                     table_release_half_o,
    input  logic                     abort_valid_i,
    input  logic         [TAG_W-1:0] abort_tag_i,

    // pre-computation
    output logic                pcms_start_o,
    output logic                pcms_start_bank_o,
    output logic [N_LOG2_W-1:0] pcms_start_n_log2_o,
    input  logic                pcms_done_i,

    // candidate start
    output logic      cand_start_o,
    output core_cfg_t core_cfg_o,
    input  logic      path_ready_i,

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

    // survivors and candidate end
    input  logic                    surv_valid_i,
    input  survivor_t    [LMAX-1:0] surv_i,
    input  sym_info_t               surv_info_i,
    input  logic                    early_term_i,
    output logic                    end_valid_o,
    output end_kind_e               end_kind_o,
    output cand_status_e            end_status_o,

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

    // look-ahead select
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
    input  logic                          node_busy_i
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int unsigned OUTSTAND_W = 4;
  localparam int unsigned SETTLE_CYC = 2;
  localparam int unsigned CYCLE_W = 24;

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_START,
    JOB_PCMS,
    JOB_RUN,
    JOB_DRAIN,
    JOB_SETTLE,
    JOB_END
  } job_state_e;

  // ==========================================================================
  // Candidate tokens
  // ==========================================================================

  job_state_e                    job_q;
  job_state_e                    job_d;
  logic                          pop;
  logic                          bank_loaded;
  cand_status_e                  pop_status;

  logic         [     TAG_W-1:0] tag_q;
  logic         [CAND_IDX_W-1:0] index_q;
  job_cfg_t                      job_cfg_q;
  logic         [  N_LOG2_W-1:0] n_log2_q;
  logic         [       K_W-1:0] k_q;
  logic         [      ID_W-1:0] id_q;
  logic                          comb_updated_q;
  logic                          half_q;
  logic                          loaded_q;
  logic                          skip_q;
  cand_status_e                  status_q;
  logic                          pcms_busy_q;
  logic                          abort_q;
  logic                          early_q;
  core_cfg_t                     cfg_q;
  core_cfg_t                     cfg_new;

  assign pop           = (job_q == JOB_IDLE) && bank_valid_i && table_valid_i && !pcms_busy_q;
  assign bank_loaded   = (bank_i.cand.status == CST_CRC_PASS);
  // A failed write-back outlasts an abort of the table, because its status is
  // the only report that the combining buffer is undefined
  assign pop_status    = (table_i.status == CST_CRC_PASS) ? bank_i.cand.status :
                         (table_i.status == CST_ABORTED && bank_i.cand.status == CST_BUS_ERROR) ?
                         CST_BUS_ERROR : table_i.status;

  assign bank_ready_o  = pop;
  assign table_ready_o = pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q          <= '0;
      index_q        <= '0;
      job_cfg_q      <= '0;
      n_log2_q       <= N_LOG2_W'(LOG2_NMIN);
      k_q            <= '0;
      id_q           <= '0;
      comb_updated_q <= 1'b0;
      half_q         <= 1'b0;
      loaded_q       <= 1'b0;
      skip_q         <= 1'b0;
      status_q       <= CST_CRC_PASS;
    end else if (pop) begin
      tag_q          <= bank_i.cand.tag;
      index_q        <= bank_i.cand.index;
      job_cfg_q      <= bank_i.cand.job;
      n_log2_q       <= bank_i.cand.n_log2;
      k_q            <= bank_i.cand.k;
      id_q           <= bank_i.cand.id;
      comb_updated_q <= bank_i.comb_updated;
      half_q         <= table_i.half;
      loaded_q       <= table_i.loaded;
      skip_q         <= (pop_status != CST_CRC_PASS);
      status_q       <= pop_status;
    end
  end

  // Pre-computation also runs for a skipped candidate whose bank was loaded,
  // so that the bank is released
  assign pcms_start_o        = pop && bank_loaded;
  assign pcms_start_bank_o   = bank_i.bank;
  assign pcms_start_n_log2_o = bank_i.cand.n_log2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pcms_busy_q <= 1'b0;
    end else if (pcms_start_o) begin
      pcms_busy_q <= 1'b1;
    end else if (pcms_done_i) begin
      pcms_busy_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Candidate configuration
  // ==========================================================================

  always_comb begin
    cfg_new              = '0;
    cfg_new.n_log2       = n_log2_q;
    cfg_new.l_log2       = job_cfg_q.l_log2;
    cfg_new.m_log2       = job_cfg_q.m_log2;
    cfg_new.q            = job_cfg_q.q;
    cfg_new.k            = k_q;
    cfg_new.crc_len      = job_cfg_q.crc_len;
    cfg_new.crc_poly     = job_cfg_q.crc_poly;
    cfg_new.crc_init     = job_cfg_q.crc_init;
    cfg_new.id           = id_q;
    cfg_new.et_threshold = job_cfg_q.et_threshold;
    cfg_new.table_half   = half_q;
    cfg_new.tag          = tag_q;
    cfg_new.index        = index_q;
    cfg_new.comb_updated = comb_updated_q;
    cfg_new.fast         = job_cfg_q.fast;
  end

  // Every candidate, skipped ones included, gets a start so that the units
  // behind see its configuration while it ends
  assign cand_start_o = (job_q == JOB_START) && path_ready_i;
  assign core_cfg_o   = cand_start_o ? cfg_new : cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else if (cand_start_o) begin
      cfg_q <= cfg_new;
    end
  end

  // ==========================================================================
  // Stage scheduler
  // ==========================================================================

  logic                  stop;
  logic                  stop_early;
  logic                  abort_hit;
  logic                  run;
  logic                  leaf_issue;
  logic                  sched_done;
  logic                  symbol_surv;
  logic                  node_end;
  logic                  node_open;
  logic [OUTSTAND_W-1:0] outstanding_q;
  logic [           1:0] settle_q;
  logic [   CYCLE_W-1:0] cycles_q;

  assign abort_hit = abort_valid_i && (abort_tag_i == tag_q) && !skip_q &&
                     (job_q inside {JOB_START, JOB_PCMS, JOB_RUN, JOB_DRAIN});
  assign stop_early = early_term_i && (job_q == JOB_RUN);
  assign stop = abort_q || early_q || abort_hit || stop_early;
  assign run = (job_q == JOB_RUN);

  // Survivors of fast-node steps are cfy_node's, and never count here
  assign symbol_surv = surv_valid_i && !surv_info_i.node;
  assign node_end    = surv_valid_i && surv_info_i.node && surv_info_i.node_end;

  cfy_seq_sched u_sched (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cand_start_i         (cand_start_o),
      .run_i                (run),
      .stop_i               (stop),
      .early_term_i         (stop_early),
      .n_log2_i             (n_log2_q),
      .l_log2_i             (job_cfg_q.l_log2),
      .m_log2_i             (job_cfg_q.m_log2),
      .leaf_issue_o         (leaf_issue),
      .done_o               (sched_done),
      .sym_req_valid_o      (sym_req_valid_o),
      .sym_req_symbol_o     (sym_req_symbol_o),
      .sym_frozen_i         (sym_frozen_i),
      .sym_all_frozen_i     (sym_all_frozen_i),
      .sym_node_fast_i      (sym_node_fast_i),
      .sym_node_class_i     (sym_node_class_i),
      .psum_req_valid_o     (psum_req_valid_o),
      .psum_req_level_o     (psum_req_level_o),
      .psum_req_base_o      (psum_req_base_o),
      .psum_l1_req_valid_o  (psum_l1_req_valid_o),
      .psum_l1_lo_base_o    (psum_l1_lo_base_o),
      .psum_l1_hi_base_o    (psum_l1_hi_base_o),
      .level_written_o      (level_written_o),
      .level_written_level_o(level_written_level_o),
      .frozen_valid_o       (frozen_valid_o),
      .frozen_symbol_o      (frozen_symbol_o),
      .surv_valid_i         (symbol_surv),
      .surv_symbol_i        (surv_info_i.symbol),
      .surv_all_frozen_i    (surv_info_i.all_frozen),
      .surv_last_i          (surv_info_i.last),
      .surv_i               (surv_i),
      .op_valid_o           (op_valid_o),
      .op_func_o            (op_func_o),
      .op_leaf_o            (op_leaf_o),
      .op_info_o            (op_info_o),
      .op_group_en_o        (op_group_en_o),
      .op_group_o           (op_group_o),
      .op_l1_o              (op_l1_o),
      .op_l1_right_o        (op_l1_right_o),
      .op_l1_hi16_o         (op_l1_hi16_o),
      .op_l1_lo_row_o       (op_l1_lo_row_o),
      .op_l1_hi_row_o       (op_l1_hi_row_o),
      .op_rd_level_o        (op_rd_level_o),
      .op_rd_lo_row_o       (op_rd_lo_row_o),
      .op_rd_hi_row_o       (op_rd_hi_row_o),
      .op_fold_o            (op_fold_o),
      .op_fold_log2_o       (op_fold_log2_o),
      .op_wr_o              (op_wr_o),
      .op_wr_bank_o         (op_wr_bank_o),
      .op_wr_row_o          (op_wr_row_o),
      .op_pre_o             (op_pre_o),
      .op_pass_o            (op_pass_o),
      .sel_valid_o          (sel_valid_o),
      .sel_wr_o             (sel_wr_o),
      .sel_wr_bank_o        (sel_wr_bank_o),
      .sel_wr_row_o         (sel_wr_row_o),
      .sel_leaf_o           (sel_leaf_o),
      .sel_info_o           (sel_info_o),
      .sel_size_log2_o      (sel_size_log2_o),
      .node_start_o         (node_start_o),
      .node_kind_o          (node_kind_o),
      .node_level_o         (node_level_o),
      .node_size_log2_o     (node_size_log2_o),
      .node_base_o          (node_base_o),
      .node_last_o          (node_last_o),
      .cap_valid_o          (cap_valid_o),
      .cap_last_o           (cap_last_o),
      .cap_elem_o           (cap_elem_o),
      .cap_lane_lo_o        (cap_lane_lo_o),
      .cap_width_log2_o     (cap_width_log2_o),
      .node_done_i          (node_done_i),
      .node_psum_done_i     (node_psum_done_i),
      .node_busy_i          (node_busy_i),
      .node_end_i           (node_end),
      .node_open_o          (node_open)
  );
  // ==========================================================================
  // Job sequencer
  // ==========================================================================

  always_comb begin
    job_d = job_q;
    case (job_q)
      JOB_IDLE: begin
        if (pop) begin
          job_d = JOB_START;
        end
      end
      JOB_START: begin
        if (path_ready_i) begin
          job_d = skip_q ? JOB_END : JOB_PCMS;
        end
      end
      JOB_PCMS: begin
        if (!pcms_busy_q || pcms_done_i) begin
          job_d = (abort_q || abort_hit) ? JOB_END : JOB_RUN;
        end
      end
      JOB_RUN: begin
        if (stop) begin
          job_d = JOB_DRAIN;
        end else if (sched_done) begin
          job_d = JOB_SETTLE;
        end
      end
      // A node whose last capture has issued runs its steps to the end, and
      // its staging register drains, before the candidate ends
      JOB_DRAIN: begin
        if ((outstanding_q == '0 || (outstanding_q == OUTSTAND_W'(1) && symbol_surv)) &&
            !node_open && !node_busy_i) begin
          job_d = JOB_END;
        end
      end
      JOB_SETTLE: begin
        if (settle_q == 2'(SETTLE_CYC - 1)) begin
          job_d = JOB_END;
        end
      end
      JOB_END: begin
        job_d = JOB_IDLE;
      end
      default: begin
        job_d = JOB_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q         <= JOB_IDLE;
      abort_q       <= 1'b0;
      early_q       <= 1'b0;
      outstanding_q <= '0;
      settle_q      <= '0;
      cycles_q      <= '0;
    end else begin
      job_q <= job_d;

      if (pop) begin
        abort_q <= 1'b0;
        early_q <= 1'b0;
      end else begin
        if (abort_hit && !early_q) begin
          abort_q <= 1'b1;
        end
        if (early_term_i && !abort_q && (job_q inside {JOB_RUN, JOB_DRAIN, JOB_SETTLE})) begin
          early_q <= 1'b1;
        end
      end

      if (leaf_issue && !symbol_surv) begin
        outstanding_q <= outstanding_q + OUTSTAND_W'(1);
      end else if (!leaf_issue && symbol_surv && outstanding_q != '0) begin
        outstanding_q <= outstanding_q - OUTSTAND_W'(1);
      end

      settle_q <= (job_q == JOB_SETTLE) ? settle_q + 2'd1 : '0;

      // Decode cycles of the current candidate, kept for the testbench
      if (cand_start_o) begin
        cycles_q <= '0;
      end else if (job_q != JOB_IDLE) begin
        cycles_q <= cycles_q + CYCLE_W'(1);
      end
    end
  end

  // ==========================================================================
  // Candidate end
  // ==========================================================================

  always_comb begin
    end_valid_o  = (job_q == JOB_END);
    end_kind_o   = END_DECODED;
    end_status_o = CST_CRC_PASS;
    if (skip_q) begin
      end_kind_o   = END_SKIPPED;
      end_status_o = status_q;
    end else if (early_q) begin
      end_kind_o   = END_EARLY_TERM;
      end_status_o = CST_EARLY_TERM;
    end else if (abort_q) begin
      end_kind_o   = END_ABORTED;
      end_status_o = CST_ABORTED;
    end
  end

  assign table_release_o      = end_valid_o && loaded_q;
  assign table_release_half_o = half_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ASSERT_STABLE_HS(a_bank_stable, bank_valid_i, bank_ready_o, bank_i)
  `CFY_ASSERT_STABLE_HS(a_table_stable, table_valid_i, table_ready_o, table_i)
  `CFY_ASSERT(a_start_ready, cand_start_o |-> path_ready_i)
  `CFY_ASSERT(a_surv_known_state, surv_valid_i |-> job_q inside {JOB_RUN, JOB_DRAIN, JOB_SETTLE})
  `CFY_ASSERT(a_surv_outstanding, symbol_surv |-> outstanding_q != '0 || leaf_issue)
  `CFY_ASSERT(a_node_surv_open, surv_valid_i && surv_info_i.node |-> node_open)
  `CFY_ASSERT(a_pcms_done_busy, pcms_done_i |-> pcms_busy_q)
  `CFY_ASSERT_NEVER(a_pcms_overlap, pcms_start_o && pcms_busy_q)
  `CFY_ASSERT(a_end_once, end_valid_o |=> !end_valid_o)
  `CFY_ASSERT_NEVER(a_outstanding_wrap, leaf_issue && outstanding_q == '1)

  logic unused_inputs;
  assign unused_inputs = ^{surv_i, surv_info_i.frozen, cycles_q};

endmodule
