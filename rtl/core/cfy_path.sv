// ============================================================================
// cfy_path.sv : path bookkeeping and the result stream
// ============================================================================

`include "cfy_assert.svh"

module cfy_path
  import cfy_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                cand_start_i,
    input  core_cfg_t                                           cfg_i,
    output logic                                                path_ready_o,
    input  logic                                                surv_valid_i,
    input  survivor_t    [    LMAX-1:0]                         surv_i,
    input  sym_info_t                                           surv_info_i,
    input  pm_t          [    LMAX-1:0]                         pm_i,
    input  logic         [OFFSET_W-1:0]                         offset_i,
    input  logic         [OFFSET_W-1:0]                         early_term_offset_i,
    input  logic                                                frozen_valid_i,
    input  logic         [   SYM_W-1:0]                         frozen_symbol_i,
    input  logic                                                level_written_i,
    input  logic         [ LEVEL_W-1:0]                         level_written_level_i,
    input  logic                                                psum_req_valid_i,
    input  logic         [ LEVEL_W-1:0]                         psum_req_level_i,
    input  logic         [   POS_W-1:0]                         psum_req_base_i,
    output logic         [   LANES-1:0]                         psum_lanes_o,
    input  logic                                                psum_l1_req_valid_i,
    input  logic         [   POS_W-1:0]                         psum_l1_lo_base_i,
    input  logic         [   POS_W-1:0]                         psum_l1_hi_base_i,
    output logic         [   LANES-1:0]                         psum_l1_lo_o,
    output logic         [   LANES-1:0]                         psum_l1_hi_o,
    output logic         [    LMAX-1:0][SLOT_W-1:0]             slot_of_pos_o,
    output logic         [    LMAX-1:0][LEVELS-1:0][SLOT_W-1:0] rd_ptr_o,
    output logic                                                apply_valid_o,
    output logic         [    LMAX-1:0][SLOT_W-1:0]             apply_source_o,
    output logic         [    LMAX-1:0][ HYP_W-1:0]             apply_hyp_o,
    output logic         [    LMAX-1:0]                         apply_active_o,
    input  logic                                                stage_valid_i,
    input  node_stage_t                                         stage_i,
    output logic                                                stage_path_taken_o,
    output logic                                                node_psum_done_o,
    input  logic                                                sel_valid_i,
    input  logic         [  SLOT_W-1:0]                         sel_position_i,
    input  logic                                                sel_pass_i,
    input  logic                                                end_valid_i,
    input  end_kind_e                                           end_kind_i,
    input  cand_status_e                                        end_status_i,
    output logic                                                res_valid_o,
    input  logic                                                res_ready_i,
    output result_beat_t                                        res_o
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned END_DEPTH = 4;
  localparam int unsigned END_CNT_W = $clog2(END_DEPTH + 1);

  // Candidate as queued at its end, in end order
  typedef struct packed {
    end_kind_e             kind;
    cand_status_e          status;
    logic                  has_buf;
    logic                  buf_id;
    logic [CAND_IDX_W-1:0] index;
    logic [TAG_W-1:0]      tag;
    logic                  comb_updated;
    logic [K_W-1:0]        payload_bits;
    logic [OFFSET_W-1:0]   offset;
  } end_entry_t;

  // Candidate fields that travel with a survivor buffer
  typedef struct packed {
    logic [CAND_IDX_W-1:0] index;
    logic [TAG_W-1:0]      tag;
    logic                  comb_updated;
    logic [K_W-1:0]        payload_bits;
  } cand_info_t;

  // ==========================================================================
  // Slot table and read pointers
  // ==========================================================================

  logic                        apply_valid;
  logic [LMAX-1:0][SLOT_W-1:0] pos_of_slot;
  logic [LMAX-1:0][SLOT_W-1:0] apply_source;
  logic [LMAX-1:0][ HYP_W-1:0] apply_hyp;
  logic [LMAX-1:0]             apply_active;

  cfy_ptr #(
      .SLOTS      (LMAX),
      .LEVEL_COUNT(LEVELS)
  ) u_ptr (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cand_start_i         (cand_start_i),
      .surv_valid_i         (surv_valid_i),
      .surv_i               (surv_i),
      .surv_all_frozen_i    (surv_info_i.all_frozen),
      .level_written_i      (level_written_i),
      .level_written_level_i(level_written_level_i),
      .slot_of_pos_o        (slot_of_pos_o),
      .pos_of_slot_o        (pos_of_slot),
      .rd_ptr_o             (rd_ptr_o),
      .apply_valid_o        (apply_valid),
      .apply_source_o       (apply_source),
      .apply_hyp_o          (apply_hyp),
      .apply_active_o       (apply_active)
  );

  assign apply_valid_o  = apply_valid;
  assign apply_source_o = apply_source;
  assign apply_hyp_o    = apply_hyp;
  assign apply_active_o = apply_active;

  // ==========================================================================
  // Partial sums
  // ==========================================================================

  // Decisions, all-frozen symbols and node ends share one update stage. A
  // decision or all-frozen symbol reaches the partial sums in the second
  // cycle after its pulse, and look-ups select their lanes a cycle after the
  // request, so a request from the first cycle after the pulse already sees
  // the update. An all-frozen symbol can be announced in the same cycle as
  // the decision before it only when its index is odd, and such a symbol
  // changes no partial sum, so the decision takes the stage. A node step
  // only moves the sums of forked paths.
  logic                               frozen_q;
  logic [      POS_W-1:0]             frozen_base_q;
  logic [      POS_W-1:0]             info_base_q;
  logic                               info_node_q;
  logic                               upd_valid;
  logic                               upd_write;
  logic [      POS_W-1:0]             upd_base;
  logic [NODE_SIZE_W-1:0]             upd_size_log2;
  logic [       LMAX-1:0][SLOT_W-1:0] upd_source;
  logic [       LMAX-1:0][ LANES-1:0] upd_code;
  logic [       LMAX-1:0][ LANES-1:0] symbol_code;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frozen_q <= 1'b0;
    end else begin
      frozen_q <= frozen_valid_i && !cand_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frozen_valid_i) frozen_base_q <= POS_W'(frozen_symbol_i) << cfg_i.m_log2;
    if (surv_valid_i && !surv_info_i.all_frozen) begin
      info_base_q <= POS_W'(surv_info_i.symbol) << cfg_i.m_log2;
      info_node_q <= surv_info_i.node;
    end
  end

  // Code bits of each slot's decided symbol, repeated over the lanes
  always_comb begin
    for (int s = 0; s < LMAX; s++) begin
      logic [MMAX-1:0] bits;
      logic [MMAX-1:0] repeated;
      bits = symbol_code_bits(apply_active[s] ? apply_hyp[s] : '0, cfg_i.m_log2);
      case (cfg_i.m_log2)
        2'd0:    repeated = {MMAX{bits[0]}};
        2'd1:    repeated = {2{bits[1:0]}};
        default: repeated = bits;
      endcase
      for (int j = 0; j < LANES; j++) symbol_code[s][j] = repeated[j%MMAX];
    end
  end

  // --------------------------------------------------------------------------
  // Node end
  // --------------------------------------------------------------------------

  // The node's codewords go in by slot, through the slot table left by its
  // last step. A REP node's codeword is its decision v on every element and
  // a rate-0 node's is zero, so both repeat bit 0.
  logic                             node_psum_write;
  logic                             node_psum_written_q;
  logic                             node_psum_done_q;
  logic [LANE_IDX_W-1:0]            node_code_mask;
  logic [      LMAX-1:0][LANES-1:0] node_code;

  assign node_psum_write = stage_valid_i && !node_psum_written_q && !apply_valid && !cand_start_i;

  always_comb begin
    node_code_mask = '0;
    if (stage_i.kind == NODE_RATE1 || stage_i.kind == NODE_SPC) begin
      node_code_mask = LANE_IDX_W'((LANES'(1) << stage_i.size_log2) - LANES'(1));
    end
    for (int s = 0; s < LMAX; s++) begin
      logic [LANES-1:0] codeword;
      codeword = stage_i.x[pos_of_slot[s]];
      for (int j = 0; j < LANES; j++) begin
        node_code[s][j] = codeword[LANE_IDX_W'(j)&node_code_mask];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_psum_written_q <= 1'b0;
      node_psum_done_q    <= 1'b0;
    end else if (cand_start_i) begin
      node_psum_written_q <= 1'b0;
      node_psum_done_q    <= 1'b0;
    end else begin
      node_psum_done_q <= node_psum_write;
      if (!stage_valid_i) node_psum_written_q <= 1'b0;
      else if (node_psum_write) node_psum_written_q <= 1'b1;
    end
  end

  assign node_psum_done_o = node_psum_done_q;

  // --------------------------------------------------------------------------
  // Update select
  // --------------------------------------------------------------------------

  always_comb begin
    upd_valid     = apply_valid || node_psum_write || frozen_q;
    upd_write     = 1'b1;
    upd_base      = frozen_base_q;
    upd_size_log2 = NODE_SIZE_W'(cfg_i.m_log2);
    upd_code      = '0;
    for (int s = 0; s < LMAX; s++) upd_source[s] = SLOT_W'(s);
    if (apply_valid) begin
      upd_write  = !info_node_q;
      upd_base   = info_base_q;
      upd_code   = symbol_code;
      upd_source = apply_source;
    end else if (node_psum_write) begin
      upd_base      = stage_i.base;
      upd_size_log2 = stage_i.size_log2;
      upd_code      = node_code;
    end
  end

  cfy_psum u_psum (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cand_start_i       (cand_start_i),
      .cfg_i              (cfg_i),
      .upd_valid_i        (upd_valid),
      .upd_write_i        (upd_write),
      .upd_base_i         (upd_base),
      .upd_size_log2_i    (upd_size_log2),
      .upd_source_i       (upd_source),
      .upd_code_i         (upd_code),
      .node_write_i       (node_psum_write),
      .node_base_i        (stage_i.base),
      .node_size_log2_i   (stage_i.size_log2),
      .node_code_i        (node_code),
      .psum_req_valid_i   (psum_req_valid_i),
      .psum_req_level_i   (psum_req_level_i),
      .psum_req_base_i    (psum_req_base_i),
      .psum_lanes_o       (psum_lanes_o),
      .psum_l1_req_valid_i(psum_l1_req_valid_i),
      .psum_l1_lo_base_i  (psum_l1_lo_base_i),
      .psum_l1_hi_base_i  (psum_l1_hi_base_i),
      .psum_l1_lo_o       (psum_l1_lo_o),
      .psum_l1_hi_o       (psum_l1_hi_o)
  );

  // ==========================================================================
  // Survivor buffers
  // ==========================================================================

  logic                                   open_q;
  logic                                   cur_buf_q;
  logic       [  BUFFERS-1:0]             busy_q;
  logic                                   start_buf;
  cand_info_t [  BUFFERS-1:0]             info_q;
  cand_info_t                             start_info;
  logic                                   await_sel_q;
  logic                                   await_buf_q;
  logic       [  BUFFERS-1:0]             sel_done_q;
  logic       [  BUFFERS-1:0][SLOT_W-1:0] sel_position_q;
  logic       [  BUFFERS-1:0]             sel_pass_q;
  pm_t        [  BUFFERS-1:0]             sel_pm_q;
  logic                                   free_buf;
  logic                                   end_push_ready;
  logic       [END_CNT_W-1:0]             end_count;
  logic                                   release_buf;
  logic                                   release_id;

  // A new candidate takes buffer 0 unless it is still busy
  assign start_buf = busy_q[0] ? 1'b1 : 1'b0;

  always_comb begin
    start_info.index = cfg_i.index;
    start_info.tag = cfg_i.tag;
    start_info.comb_updated = cfg_i.comb_updated;
    start_info.payload_bits = (32'(cfg_i.k) > 32'(cfg_i.crc_len))
                            ? cfg_i.k - K_W'(cfg_i.crc_len) : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      cur_buf_q   <= 1'b0;
      busy_q      <= '0;
      info_q      <= '0;
      await_sel_q <= 1'b0;
      await_buf_q <= 1'b0;
      sel_done_q  <= '0;
      sel_pass_q  <= '0;
    end else begin
      if (release_buf) busy_q[release_id] <= 1'b0;

      if (cand_start_i) begin
        open_q                <= 1'b1;
        cur_buf_q             <= start_buf;
        busy_q[start_buf]     <= 1'b1;
        info_q[start_buf]     <= start_info;
        sel_done_q[start_buf] <= 1'b0;
      end else if (end_valid_i) begin
        open_q <= 1'b0;
      end

      if (surv_valid_i && surv_info_i.last && open_q) begin
        await_sel_q <= 1'b1;
        await_buf_q <= cur_buf_q;
      end else if (sel_valid_i) begin
        await_sel_q <= 1'b0;
      end

      if (sel_valid_i && await_sel_q) begin
        sel_done_q[await_buf_q] <= 1'b1;
        sel_pass_q[await_buf_q] <= sel_pass_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_valid_i && await_sel_q) begin
      sel_position_q[await_buf_q] <= sel_position_i;
      sel_pm_q[await_buf_q]       <= pm_i[sel_position_i];
    end
  end

  assign free_buf     = !busy_q[0] || !busy_q[1];
  assign path_ready_o = free_buf && !open_q && !await_sel_q && 32'(end_count) <= END_DEPTH - 2;

  // ==========================================================================
  // End queue
  // ==========================================================================

  end_entry_t end_entry;
  end_entry_t head;
  logic       head_valid;
  logic       head_pop;

  always_comb begin
    end_entry.kind         = end_kind_i;
    end_entry.status       = end_status_i;
    end_entry.has_buf      = open_q;
    end_entry.buf_id       = cur_buf_q;
    end_entry.index        = open_q ? info_q[cur_buf_q].index : cfg_i.index;
    end_entry.tag          = open_q ? info_q[cur_buf_q].tag : cfg_i.tag;
    end_entry.comb_updated = open_q ? info_q[cur_buf_q].comb_updated : cfg_i.comb_updated;
    end_entry.payload_bits = info_q[cur_buf_q].payload_bits;
    end_entry.offset       = (end_kind_i == END_EARLY_TERM) ? early_term_offset_i : offset_i;
  end

  cfy_fifo #(
      .DEPTH        (END_DEPTH),
      .T            (end_entry_t),
      .CHECK_PUSH_HS(1'b0)
  ) u_end_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(end_valid_i),
      .push_ready_o(end_push_ready),
      .push_data_i (end_entry),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      .count_o     (end_count)
  );

  // ==========================================================================
  // Result stream
  // ==========================================================================

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_RECORD,
    OUT_PAYLOAD
  } out_state_e;

  out_state_e                   out_state_q;
  logic                         head_decoded;
  logic                         head_ready;
  logic                         head_payload;
  logic                         tb_start;
  logic                         tb_busy;
  logic                         beat_valid;
  logic        [AXI_DATA_W-1:0] beat_data;
  logic                         beat_last;
  logic                         beat_ready;
  result_rec_t                  record;
  logic                         record_done;

  assign head_decoded = head.kind == END_DECODED && head.has_buf;
  assign head_ready   = head_valid && (!head_decoded || sel_done_q[head.buf_id]);
  assign head_payload = head_decoded && head.payload_bits != '0;
  assign tb_start     = out_state_q == OUT_IDLE && head_ready && head_payload && !tb_busy;

  always_comb begin
    record              = '0;
    record.index        = head.index;
    record.tag          = head.tag;
    record.comb_updated = head.comb_updated;
    case (head.kind)
      END_DECODED: begin
        record.status       = sel_pass_q[head.buf_id] ? CST_CRC_PASS : CST_CRC_FAIL;
        record.crc_pass     = sel_pass_q[head.buf_id];
        record.position     = REC_POS_W'(sel_position_q[head.buf_id]);
        record.best_pm      = sel_pm_q[head.buf_id];
        record.offset       = head.offset;
        record.payload_bits = head.payload_bits;
      end
      END_EARLY_TERM: begin
        record.status     = CST_EARLY_TERM;
        record.early_term = 1'b1;
        record.best_pm    = '0;
        record.offset     = head.offset;
      end
      END_ABORTED: record.status = CST_ABORTED;
      default:     record.status = head.status;
    endcase
  end

  always_comb begin
    res_valid_o = 1'b0;
    res_o       = '0;
    beat_ready  = 1'b0;
    case (out_state_q)
      OUT_RECORD: begin
        res_valid_o  = 1'b1;
        res_o.data   = AXI_DATA_W'(record);
        res_o.record = 1'b1;
        res_o.last   = !head_payload;
      end
      OUT_PAYLOAD: begin
        res_valid_o = beat_valid;
        res_o.data  = beat_data;
        res_o.last  = beat_last;
        beat_ready  = res_ready_i;
      end
      default: ;
    endcase
  end

  assign record_done = out_state_q == OUT_RECORD && res_ready_i;
  assign head_pop    = (record_done && !head_payload)
                    || (out_state_q == OUT_PAYLOAD && beat_valid && res_ready_i && beat_last);
  assign release_buf = head_pop && head.has_buf;
  assign release_id = head.buf_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_state_q <= OUT_IDLE;
    end else begin
      case (out_state_q)
        OUT_IDLE:    if (head_ready && !tb_busy) out_state_q <= OUT_RECORD;
        OUT_RECORD:  if (res_ready_i) out_state_q <= head_payload ? OUT_PAYLOAD : OUT_IDLE;
        OUT_PAYLOAD: if (beat_valid && res_ready_i && beat_last) out_state_q <= OUT_IDLE;
        default:     out_state_q <= OUT_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Node staging handshake
  // ==========================================================================

  // The staging register is released once the partial sums are written and
  // the survivor memory holds the node's entries. The two may finish in
  // either order.
  logic node_trace_taken;
  logic node_trace_done_q;
  logic node_path_taken_q;
  logic node_psum_ok;
  logic node_trace_ok;

  assign node_psum_ok = node_psum_written_q || node_psum_write;
  assign node_trace_ok = node_trace_done_q || node_trace_taken;
  assign stage_path_taken_o = stage_valid_i && !cand_start_i && !node_path_taken_q
                              && node_psum_ok && node_trace_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_trace_done_q <= 1'b0;
      node_path_taken_q <= 1'b0;
    end else if (cand_start_i || !stage_valid_i) begin
      node_trace_done_q <= 1'b0;
      node_path_taken_q <= 1'b0;
    end else begin
      if (node_trace_taken) node_trace_done_q <= 1'b1;
      if (stage_path_taken_o) node_path_taken_q <= 1'b1;
    end
  end

  cfy_trace u_trace (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cand_start_i     (cand_start_i),
      .wr_buf_i         (start_buf),
      .m_log2_i         (cfg_i.m_log2),
      .surv_valid_i     (surv_valid_i && open_q),
      .surv_i           (surv_i),
      .surv_info_i      (surv_info_i),
      .stage_valid_i    (stage_valid_i),
      .stage_i          (stage_i),
      .node_taken_o     (node_trace_taken),
      .tb_start_i       (tb_start),
      .tb_buf_i         (head.buf_id),
      .tb_position_i    (sel_position_q[head.buf_id]),
      .tb_payload_bits_i(head.payload_bits),
      .tb_busy_o        (tb_busy),
      .beat_valid_o     (beat_valid),
      .beat_ready_i     (beat_ready),
      .beat_data_o      (beat_data),
      .beat_last_o      (beat_last)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifdef CFY_ASSERT_ENABLED
  logic survivors_distinct;
  logic frozen_zero;
  logic in_payload_q;

  always_comb begin
    survivors_distinct = 1'b1;
    frozen_zero        = 1'b1;
    for (int i = 0; i < LMAX; i++) begin
      if (surv_i[i].active && (surv_i[i].hyp & surv_info_i.frozen) != '0) frozen_zero = 1'b0;
      for (int j = i + 1; j < LMAX; j++) begin
        if (surv_i[i].active && surv_i[j].active && surv_i[i].source == surv_i[j].source
            && surv_i[i].hyp == surv_i[j].hyp) begin
          survivors_distinct = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_payload_q <= 1'b0;
    else if (res_valid_o && res_ready_i) in_payload_q <= !res_o.last;
  end
`endif

  `CFY_ASSERT(a_survivors_distinct, surv_valid_i && !surv_info_i.all_frozen |-> survivors_distinct)
  `CFY_ASSERT(a_frozen_decided_zero, surv_valid_i |-> frozen_zero)
  `CFY_ASSERT(a_record_first, res_valid_o && !in_payload_q |-> res_o.record)
  `CFY_ASSERT(a_payload_after_record, res_valid_o && in_payload_q |-> !res_o.record)
  `CFY_ASSERT_STABLE_HS(a_res_stable, res_valid_o, res_ready_i, res_o)
  `CFY_ASSERT(a_start_when_ready, cand_start_i |-> path_ready_o)
  `CFY_ASSERT(a_end_queue_room, end_valid_i |-> end_push_ready)
  `CFY_ASSERT(a_end_started_or_skipped, end_valid_i && !open_q |-> end_kind_i == END_SKIPPED)
  `CFY_ASSERT(
      a_decoded_has_selection,
      end_valid_i && end_kind_i == END_DECODED |-> await_sel_q || sel_done_q[cur_buf_q] || sel_valid_i)
  `CFY_ASSERT(a_frozen_with_decision_odd,
              apply_valid && frozen_q |-> ((frozen_base_q >> cfg_i.m_log2) & POS_W'(1)) != '0)
  `CFY_ASSERT_NEVER(a_frozen_with_node_step, apply_valid && info_node_q && frozen_q)
  `CFY_ASSERT_NEVER(a_frozen_with_node_end, node_psum_write && frozen_q)
  `CFY_ASSERT(a_node_taken_once, stage_path_taken_o |=> !stage_path_taken_o)
  `CFY_ASSERT(a_node_psum_once, node_psum_write |=> !node_psum_write)
  `CFY_ASSERT(
      a_stage_held,
      stage_valid_i && !stage_path_taken_o && !node_path_taken_q && !cand_start_i |=> stage_valid_i)
  `CFY_ASSERT(a_stage_stable, stage_valid_i && !cand_start_i ##1 stage_valid_i |-> $stable(stage_i))
  `CFY_ASSERT(
      a_stage_geometry,
      node_psum_write |-> 32'(stage_i.level) + 32'(stage_i.size_log2) == 32'(cfg_i.n_log2) && 32'(stage_i.size_log2) > 32'(cfg_i.m_log2))
  `CFY_ASSERT(
      a_stage_fits,
      stage_valid_i && !cand_start_i && (stage_i.kind == NODE_RATE1 || stage_i.kind == NODE_SPC) |-> (32'(1) << stage_i.size_log2) <= LANES)
  `CFY_ASSERT(a_no_survivors_beside_node, surv_valid_i |-> !(stage_valid_i && !node_path_taken_q))
  `CFY_ASSERT_KNOWN(a_ctrl_known, {cand_start_i, surv_valid_i, end_valid_i, res_valid_o,
                                   path_ready_o})

endmodule
