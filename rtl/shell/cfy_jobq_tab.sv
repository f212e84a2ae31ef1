// ============================================================================
// cfy_jobq_tab.sv : candidate checks, table cache and tokens
// ============================================================================

`include "cfy_assert.svh"

module cfy_jobq_tab
  import cfy_pkg::*;
#(
    parameter  int unsigned ENTRIES = 4,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // candidate entries
    input  logic                         ent_valid_i,
    output logic                         ent_ready_o,
    input  cand_entry_t                  ent_i,
    input  logic        [           3:0] ent_high_i,
    input  logic        [CAND_IDX_W-1:0] ent_index_i,
    input  logic                         ent_first_i,
    input  logic                         ent_last_i,
    input  logic                         ent_list_error_i,
    input  logic        [RING_IDX_W-1:0] ent_slot_i,
    input  logic        [     TAG_W-1:0] ent_tag_i,
    input  job_cfg_t                     ent_job_i,

    // aborted slots, including an abort taken in this cycle
    input logic [RING_MAX-1:0] aborted_i,

    // table reads with ID 1
    output logic                  rd_req_valid_o,
    input  logic                  rd_req_ready_i,
    output logic [AXI_ADDR_W-1:0] rd_req_addr_o,
    output logic [           8:0] rd_req_beats_o,
    input  logic                  rd_valid_i,
    output logic                  rd_ready_o,
    input  logic [AXI_DATA_W-1:0] rd_data_i,
    input  logic                  rd_last_i,
    input  logic                  rd_error_i,

    // candidate tokens
    output logic        cand_valid_o,
    input  logic        cand_ready_i,
    output cand_token_t cand_o,

    // result addresses in list order
    output logic                  res_push_valid_o,
    input  logic                  res_push_ready_i,
    output logic [AXI_ADDR_W-1:0] res_push_addr_o,
    output logic                  res_push_write_o,
    output logic                  res_push_list_error_o,
    output logic                  res_push_last_o,
    output logic [RING_IDX_W-1:0] res_push_slot_o,
    output logic [CAND_IDX_W-1:0] res_push_index_o,

    // frozen-set table
    output logic                          ftab_wr_valid_o,
    output logic                          ftab_wr_half_o,
    output logic         [           2:0] ftab_wr_addr_o,
    output logic         [AXI_DATA_W-1:0] ftab_wr_data_o,
    output logic                          table_valid_o,
    input  logic                          table_ready_i,
    output table_token_t                  table_o,
    input  logic                          table_release_i,
    input  logic                          table_release_half_i,

    output logic busy_o
);

  typedef enum logic [2:0] {
    T_IDLE,
    T_CHECK,
    T_MAP_REQ,
    T_FRZ_REQ,
    T_WAIT,
    T_EVAL,
    T_OUT
  } state_e;

  typedef enum logic [1:0] {
    L_IDLE,
    L_WAIT,
    L_COPY,
    L_TOKEN
  } load_e;

  localparam int unsigned MAP_BEATS = MAP_BYTES / BEAT_BYTES;
  localparam int unsigned ROW_W = ENTRY_W + 3;
  localparam int unsigned N_W = LOG2_NMAX + 1;

  // ==========================================================================
  // Current candidate
  // ==========================================================================

  state_e                        state_q;
  cand_entry_t                   cur_q;
  logic         [           3:0] high_q;
  logic         [CAND_IDX_W-1:0] index_q;
  logic                          first_q;
  logic                          last_q;
  logic                          list_error_q;
  logic         [RING_IDX_W-1:0] slot_q;
  logic         [     TAG_W-1:0] tag_q;
  job_cfg_t                      job_q;
  cand_status_e                  status_q;

  assign ent_ready_o = state_q == T_IDLE;

  // entry checks
  logic [N_W-1:0] n_size;
  logic           n_ok;
  logic           entry_ok;
  logic           comb_used;

  assign n_ok = cur_q.n_log2 >= 4'(LOG2_NMIN) && cur_q.n_log2 <= 4'(LOG2_NMAX);
  assign n_size = n_ok ? N_W'(1) << cur_q.n_log2 : '0;
  assign comb_used = cur_q.comb_read || cur_q.comb_write;
  assign entry_ok  = n_ok &&
                     cur_q.k >= K_W'(job_q.crc_len) + 1'b1 && cur_q.k <= n_size &&
                     cur_q.e != '0 && cur_q.e <= E_W'(EMAX) &&
                     cur_q.mode inside {RR_REPEAT, RR_PUNCTURE, RR_SHORTEN} &&
                     !(cur_q.mode == RR_REPEAT && cur_q.e < E_W'(n_size)) &&
                     !(cur_q.mode != RR_REPEAT && cur_q.e > E_W'(n_size)) &&
                     !high_q[0] && cur_q.frozen_addr[3:0] == '0 &&
                     !high_q[1] && cur_q.map_addr[3:0] == '0 &&
                     !(comb_used && (high_q[2] || cur_q.comb_addr[3:0] != '0)) &&
                     !high_q[3] && cur_q.result_addr[3:0] == '0;

  logic [3:0] frz_beats;

  assign frz_beats = (cur_q.n_log2 > 4'd7) ? 4'(1 << (cur_q.n_log2 - 4'd7)) : 4'd1;

  // ==========================================================================
  // Table cache
  // ==========================================================================

  // Entries are looked up by address (and N for frozen sets) within one job.
  // A first candidate empties both caches, and a miss never evicts the frozen
  // set that the load stage still holds.
  logic          [ENTRIES-1:0]                 map_valid_q;
  logic          [ENTRIES-1:0][AXI_ADDR_W-1:0] map_tag_q;
  logic          [ENTRIES-1:0]                 map_error_q;
  logic          [ENTRIES-1:0]                 map_perm_q;
  subblock_map_t [ENTRIES-1:0]                 map_data_q;
  logic          [ENTRIES-1:0]                 frz_valid_q;
  logic          [ENTRIES-1:0][AXI_ADDR_W-1:0] frz_tag_q;
  logic          [ENTRIES-1:0][  N_LOG2_W-1:0] frz_n_q;
  logic          [ENTRIES-1:0]                 frz_error_q;
  logic          [ENTRIES-1:0][       N_W-1:0] frz_ones_q;

  logic          [ENTRIES-1:0]                 map_match;
  logic          [ENTRIES-1:0]                 frz_match;
  logic          [ENTRY_W-1:0]                 map_hit_idx;
  logic          [ENTRY_W-1:0]                 frz_hit_idx;
  logic          [ENTRY_W-1:0]                 map_sel_q;
  logic          [ENTRY_W-1:0]                 frz_sel_q;
  logic          [ENTRY_W-1:0]                 map_next_q;
  logic          [ENTRY_W-1:0]                 frz_next_q;
  logic          [ENTRY_W-1:0]                 frz_victim;
  logic                                        map_miss_q;
  logic                                        frz_miss_q;
  logic                                        map_pending_q;
  logic                                        frz_pending_q;
  logic                                        frz_draining;

  // load stage pin
  logic                                        pin_valid;
  logic          [ENTRY_W-1:0]                 pin_idx;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_match
    assign map_match[i] = map_valid_q[i] && map_tag_q[i] == cur_q.map_addr;
    assign frz_match[i] = frz_valid_q[i] && frz_tag_q[i] == cur_q.frozen_addr &&
                          frz_n_q[i] == cur_q.n_log2;
  end

  always_comb begin
    map_hit_idx = '0;
    frz_hit_idx = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (map_match[i]) map_hit_idx = ENTRY_W'(i);
      if (frz_match[i]) frz_hit_idx = ENTRY_W'(i);
    end
  end

  assign frz_victim = (pin_valid && frz_next_q == pin_idx) ? frz_next_q + 1'b1 : frz_next_q;

  // ==========================================================================
  // Candidate sequencing
  // ==========================================================================

  logic out_ready;
  logic out_take;
  logic aborted_now;

  assign aborted_now = aborted_i[slot_q];
  assign out_take    = state_q == T_OUT && out_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= T_IDLE;
      status_q     <= CST_CRC_PASS;
      map_sel_q    <= '0;
      frz_sel_q    <= '0;
      map_next_q   <= '0;
      frz_next_q   <= '0;
      map_miss_q   <= 1'b0;
      frz_miss_q   <= 1'b0;
    end else begin
      case (state_q)
        T_IDLE: begin
          if (ent_valid_i) state_q <= T_CHECK;
        end
        T_CHECK: begin
          map_miss_q <= !(|map_match);
          frz_miss_q <= !(|frz_match);
          map_sel_q  <= (|map_match) ? map_hit_idx : map_next_q;
          frz_sel_q  <= (|frz_match) ? frz_hit_idx : frz_victim;
          if (list_error_q) begin
            status_q <= CST_BUS_ERROR;
            state_q  <= T_OUT;
          end else if (aborted_now) begin
            status_q <= CST_ABORTED;
            state_q  <= T_OUT;
          end else if (!entry_ok) begin
            status_q <= CST_MALFORMED;
            state_q  <= T_OUT;
          end else begin
            status_q <= CST_CRC_PASS;
            state_q  <= T_MAP_REQ;
          end
        end
        T_MAP_REQ: begin
          if (!map_miss_q || rd_req_ready_i) state_q <= T_FRZ_REQ;
          if (map_miss_q && rd_req_ready_i) map_next_q <= map_next_q + 1'b1;
        end
        T_FRZ_REQ: begin
          if (!frz_miss_q || rd_req_ready_i) state_q <= T_WAIT;
          if (frz_miss_q && rd_req_ready_i) frz_next_q <= frz_victim + 1'b1;
        end
        T_WAIT: begin
          if (!map_pending_q && !frz_pending_q && !frz_draining) state_q <= T_EVAL;
        end
        T_EVAL: begin
          if (map_error_q[map_sel_q] || frz_error_q[frz_sel_q]) begin
            status_q <= CST_BUS_ERROR;
          end else if (!map_perm_q[map_sel_q] ||
                       n_size - frz_ones_q[frz_sel_q] != N_W'(cur_q.k)) begin
            status_q <= CST_MALFORMED;
          end
          state_q <= T_OUT;
        end
        T_OUT: begin
          if (out_ready) state_q <= T_IDLE;
        end
        default: state_q <= T_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == T_IDLE && ent_valid_i) begin
      cur_q        <= ent_i;
      high_q       <= ent_high_i;
      index_q      <= ent_index_i;
      first_q      <= ent_first_i;
      last_q       <= ent_last_i;
      list_error_q <= ent_list_error_i;
      slot_q       <= ent_slot_i;
      tag_q        <= ent_tag_i;
      job_q        <= ent_job_i;
    end
  end

  // table read requests
  always_comb begin
    rd_req_valid_o = 1'b0;
    rd_req_addr_o  = '0;
    rd_req_beats_o = '0;
    if (state_q == T_MAP_REQ && map_miss_q) begin
      rd_req_valid_o = 1'b1;
      rd_req_addr_o  = cur_q.map_addr;
      rd_req_beats_o = 9'(MAP_BEATS);
    end else if (state_q == T_FRZ_REQ && frz_miss_q) begin
      rd_req_valid_o = 1'b1;
      rd_req_addr_o  = cur_q.frozen_addr;
      rd_req_beats_o = 9'(frz_beats);
    end
  end

  // ==========================================================================
  // Table data
  // ==========================================================================

  logic                  map_beat;
  logic                  frz_beat;
  logic                  map_half_q;
  logic [           2:0] frz_row_q;
  logic                  frz_err_acc_q;
  logic                  map_err_acc_q;
  logic [ SUBBLOCKS-1:0] seen_q;
  logic [ SUBBLOCKS-1:0] seen_beat;
  logic [AXI_DATA_W-1:0] frz_mask;

  assign rd_ready_o = 1'b1;
  assign map_beat   = rd_valid_i && map_pending_q;
  assign frz_beat   = rd_valid_i && !map_pending_q && frz_pending_q;

  // sub-block values present in this beat
  always_comb begin
    seen_beat = '0;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      seen_beat[rd_data_i[8*b+:SUBBLOCK_W]] = 1'b1;
    end
  end

  // frozen bits past N in a short beat are not counted
  always_comb begin
    frz_mask = '1;
    if (cur_q.n_log2 == 4'd5) frz_mask = AXI_DATA_W'({32{1'b1}});
    else if (cur_q.n_log2 == 4'd6) frz_mask = AXI_DATA_W'({64{1'b1}});
  end

  // popcount pipeline, four 32-bit chunks then their sum
  logic [    3:0][5:0] chunk_q;
  logic                chunk_valid_q;
  logic                chunk_last_q;
  logic [N_W-1:0]      ones_acc_q;
  logic [N_W-1:0]      ones_sum;

  assign ones_sum     = ones_acc_q + N_W'(chunk_q[0]) + N_W'(chunk_q[1]) +
                        N_W'(chunk_q[2]) + N_W'(chunk_q[3]);
  assign frz_draining = chunk_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_valid_q   <= '0;
      frz_valid_q   <= '0;
      map_pending_q <= 1'b0;
      frz_pending_q <= 1'b0;
      map_half_q    <= 1'b0;
      frz_row_q     <= '0;
      frz_err_acc_q <= 1'b0;
      map_err_acc_q <= 1'b0;
      seen_q        <= '0;
      chunk_valid_q <= 1'b0;
      chunk_last_q  <= 1'b0;
    end else begin
      // every job starts with empty caches
      if (state_q == T_IDLE && ent_valid_i && ent_first_i) begin
        map_valid_q <= '0;
        frz_valid_q <= '0;
      end

      // a miss claims its entry when the read is requested
      if (state_q == T_MAP_REQ && map_miss_q && rd_req_ready_i) begin
        map_valid_q[map_sel_q] <= 1'b0;
        map_pending_q          <= 1'b1;
        map_half_q             <= 1'b0;
        map_err_acc_q          <= 1'b0;
        seen_q                 <= '0;
      end
      if (state_q == T_FRZ_REQ && frz_miss_q && rd_req_ready_i) begin
        frz_valid_q[frz_sel_q] <= 1'b0;
        frz_pending_q          <= 1'b1;
        frz_row_q              <= '0;
        frz_err_acc_q          <= 1'b0;
      end

      if (map_beat) begin
        map_half_q    <= 1'b1;
        map_err_acc_q <= map_err_acc_q || rd_error_i;
        seen_q        <= seen_q | seen_beat;
        if (rd_last_i) begin
          map_pending_q          <= 1'b0;
          map_valid_q[map_sel_q] <= 1'b1;
        end
      end

      chunk_valid_q <= frz_beat;
      chunk_last_q  <= frz_beat && rd_last_i;
      if (frz_beat) begin
        frz_row_q     <= frz_row_q + 1'b1;
        frz_err_acc_q <= frz_err_acc_q || rd_error_i;
        if (rd_last_i) frz_pending_q <= 1'b0;
      end
      if (chunk_valid_q && chunk_last_q) frz_valid_q[frz_sel_q] <= 1'b1;
    end
  end

  // Cache contents
  always_ff @(posedge clk_i) begin
    if (state_q == T_MAP_REQ && map_miss_q && rd_req_ready_i) map_tag_q[map_sel_q] <= cur_q.map_addr;
    if (state_q == T_FRZ_REQ && frz_miss_q && rd_req_ready_i) begin
      frz_tag_q[frz_sel_q] <= cur_q.frozen_addr;
      frz_n_q[frz_sel_q]   <= cur_q.n_log2;
      ones_acc_q           <= '0;
    end
    if (map_beat && rd_last_i) begin
      map_error_q[map_sel_q] <= map_err_acc_q || rd_error_i;
      map_perm_q[map_sel_q]  <= &(seen_q | seen_beat);
    end
    if (frz_beat) begin
      for (int c = 0; c < 4; c++) begin
        chunk_q[c] <= 6'($countones(rd_data_i[32*c+:32] & frz_mask[32*c+:32]));
      end
      if (rd_last_i) frz_error_q[frz_sel_q] <= frz_err_acc_q || rd_error_i;
    end
    if (chunk_valid_q) begin
      ones_acc_q <= ones_sum;
      if (chunk_last_q) frz_ones_q[frz_sel_q] <= ones_sum;
    end
    if (map_beat) begin
      for (int b = 0; b < BEAT_BYTES; b++) begin
        map_data_q[map_sel_q][BEAT_BYTES*map_half_q+b] <= rd_data_i[8*b+:SUBBLOCK_W];
      end
    end
  end

  // staged frozen sets, eight beats per entry
  logic                  stage_re;
  logic [     ROW_W-1:0] stage_raddr;
  logic [AXI_DATA_W-1:0] stage_rdata;

  cfy_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(ENTRIES * FROZEN_BEATS_MAX)
  ) u_stage (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (frz_beat),
      .waddr_i({frz_sel_q, frz_row_q}),
      .wdata_i(rd_data_i),
      .re_i   (stage_re),
      .raddr_i(stage_raddr),
      .rdata_o(stage_rdata)
  );

  // ==========================================================================
  // Tokens
  // ==========================================================================

  logic         cand_valid_q;
  cand_token_t  cand_q;
  load_e        load_q;
  cand_status_e out_status;

  assign out_status = aborted_now ? CST_ABORTED : status_q;
  assign out_ready  = (!cand_valid_q || cand_ready_i) && load_q == L_IDLE && res_push_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
    end else begin
      if (cand_valid_q && cand_ready_i) cand_valid_q <= 1'b0;
      if (out_take) cand_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_take) begin
      cand_q.tag        <= tag_q;
      cand_q.index      <= index_q;
      cand_q.first      <= first_q;
      cand_q.last       <= last_q;
      cand_q.status     <= out_status;
      cand_q.job        <= job_q;
      cand_q.n_log2     <= cur_q.n_log2;
      cand_q.k          <= cur_q.k;
      cand_q.e          <= cur_q.e;
      cand_q.mode       <= cur_q.mode;
      cand_q.llr_shift  <= cur_q.llr_shift;
      cand_q.comb_read  <= cur_q.comb_read;
      cand_q.comb_write <= cur_q.comb_write;
      cand_q.comb_addr  <= cur_q.comb_addr;
      cand_q.id         <= cur_q.id;
      cand_q.map        <= (out_status == CST_CRC_PASS) ? map_data_q[map_sel_q] : '0;
    end
  end

  assign cand_valid_o          = cand_valid_q;
  assign cand_o                = cand_q;

  // A record is written only where its address passes the checks
  assign res_push_valid_o      = out_take;
  assign res_push_addr_o       = cur_q.result_addr;
  assign res_push_write_o      = !list_error_q && !high_q[3] && cur_q.result_addr[3:0] == '0;
  assign res_push_list_error_o = list_error_q;
  assign res_push_last_o       = last_q;
  assign res_push_slot_o       = slot_q;
  assign res_push_index_o      = index_q;

  // ==========================================================================
  // Frozen-set load
  // ==========================================================================

  logic         [           1:0] half_free_q;
  cand_status_e                  ld_status_q;
  logic         [   ENTRY_W-1:0] ld_entry_q;
  logic         [           3:0] ld_beats_q;
  logic         [RING_IDX_W-1:0] ld_slot_q;
  logic         [           2:0] ld_row_q;
  logic                          ld_half_q;
  logic                          ld_loaded_q;
  logic                          wr_valid_q;
  logic         [           2:0] wr_addr_q;
  logic                          table_valid_q;
  table_token_t                  table_q;
  logic                          half_pick;

  assign pin_valid   = load_q != L_IDLE && ld_status_q == CST_CRC_PASS;
  assign pin_idx     = ld_entry_q;
  assign half_pick   = !half_free_q[0];
  assign stage_re    = load_q == L_COPY;
  assign stage_raddr = {ld_entry_q, ld_row_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q        <= L_IDLE;
      half_free_q   <= 2'b11;
      ld_status_q   <= CST_CRC_PASS;
      ld_entry_q    <= '0;
      ld_beats_q    <= '0;
      ld_slot_q     <= '0;
      ld_row_q      <= '0;
      ld_half_q     <= 1'b0;
      ld_loaded_q   <= 1'b0;
      wr_valid_q    <= 1'b0;
      wr_addr_q     <= '0;
      table_valid_q <= 1'b0;
      table_q       <= '0;
    end else begin
      wr_valid_q <= stage_re;
      wr_addr_q  <= ld_row_q;
      if (table_valid_q && table_ready_i) table_valid_q <= 1'b0;
      if (table_release_i) half_free_q[table_release_half_i] <= 1'b1;

      case (load_q)
        L_IDLE: begin
          if (out_take) begin
            ld_status_q <= out_status;
            ld_entry_q  <= frz_sel_q;
            ld_beats_q  <= frz_beats;
            ld_slot_q   <= slot_q;
            ld_row_q    <= '0;
            ld_loaded_q <= 1'b0;
            load_q      <= L_WAIT;
          end
        end
        L_WAIT: begin
          if (ld_status_q != CST_CRC_PASS) begin
            load_q <= L_TOKEN;
          end else if (aborted_i[ld_slot_q]) begin
            ld_status_q <= CST_ABORTED;
            load_q      <= L_TOKEN;
          end else if (|half_free_q) begin
            ld_half_q              <= half_pick;
            half_free_q[half_pick] <= 1'b0;
            ld_loaded_q            <= 1'b1;
            load_q                 <= L_COPY;
          end
        end
        L_COPY: begin
          ld_row_q <= ld_row_q + 1'b1;
          if (4'(ld_row_q) == ld_beats_q - 1'b1) load_q <= L_TOKEN;
        end
        L_TOKEN: begin
          // the last table write leaves in this cycle, ahead of the token
          if (!table_valid_q || table_ready_i) begin
            table_valid_q  <= 1'b1;
            table_q.half   <= ld_loaded_q ? ld_half_q : 1'b0;
            table_q.loaded <= ld_loaded_q;
            table_q.status <= ld_status_q;
            load_q         <= L_IDLE;
          end
        end
        default: load_q <= L_IDLE;
      endcase
    end
  end

  assign ftab_wr_valid_o = wr_valid_q;
  assign ftab_wr_half_o  = ld_half_q;
  assign ftab_wr_addr_o  = wr_addr_q;
  assign ftab_wr_data_o  = stage_rdata;
  assign table_valid_o   = table_valid_q;
  assign table_o         = table_q;

  assign busy_o          = state_q != T_IDLE || load_q != L_IDLE || cand_valid_q || table_valid_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `CFY_ASSERT_STABLE_HS(a_cand_hs, cand_valid_o, cand_ready_i, cand_o)
  `CFY_ASSERT_STABLE_HS(a_table_hs, table_valid_o, table_ready_i, table_o)
  `CFY_ASSERT_NEVER(a_release_free, table_release_i && half_free_q[table_release_half_i])
  `CFY_ASSERT_NEVER(a_write_free, ftab_wr_valid_o && half_free_q[ftab_wr_half_o])
  `CFY_ASSERT_NEVER(a_beat_unexpected, rd_valid_i && !map_pending_q && !frz_pending_q)
  `CFY_ASSERT_NEVER(a_evict_pinned,
                    state_q == T_FRZ_REQ && frz_miss_q && pin_valid && frz_sel_q == pin_idx)
  `CFY_ASSERT(a_hit_onehot, $onehot0(map_match) && $onehot0(frz_match))
  `CFY_ASSERT_NEVER(a_map_beats, map_beat && !map_half_q && rd_last_i)
  `CFY_ASSERT_KNOWN(a_ctrl_known, {state_q, load_q, cand_valid_o, table_valid_o, ftab_wr_valid_o})

endmodule
