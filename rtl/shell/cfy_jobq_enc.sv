// ============================================================================
// cfy_jobq_enc.sv : encode ring fetch and completion
// ============================================================================

`include "cfy_assert.svh"

module cfy_jobq_enc
  import cfy_pkg::*;
#(
    parameter int unsigned JOBS = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  ring_cfg_t   ring_i,
    output ring_state_t state_o,
    output logic        busy_o,

    // reads with ID 3
    output logic                  rd_req_valid_o,
    input  logic                  rd_req_ready_i,
    output logic [AXI_ADDR_W-1:0] rd_req_addr_o,
    output logic [           8:0] rd_req_beats_o,
    input  logic                  rd_valid_i,
    output logic                  rd_ready_o,
    input  logic [AXI_DATA_W-1:0] rd_data_i,
    input  logic                  rd_last_i,
    input  logic                  rd_error_i,

    // encoder
    output logic                       ftab_wr_valid_o,
    output logic      [FTAB_ROW_W-1:0] ftab_wr_addr_o,
    output logic      [AXI_DATA_W-1:0] ftab_wr_data_o,
    output logic                       job_valid_o,
    input  logic                       job_ready_i,
    output enc_job_t                   job_o,
    input  logic                       done_valid_i,
    output logic                       done_ready_o,
    input  enc_done_t                  done_i,

    // status words
    output logic                         stat_valid_o,
    input  logic                         stat_ready_i,
    output logic        [RING_IDX_W-1:0] stat_slot_o,
    output logic        [     TAG_W-1:0] stat_tag_o,
    output job_status_e                  stat_status_o,
    input  logic                         stat_done_i
);

  typedef enum logic [3:0] {
    F_IDLE,
    F_DESC,
    F_CHECK,
    F_MAP_REQ,
    F_MAP,
    F_IDLE_WAIT,
    F_FROZEN_REQ,
    F_FROZEN,
    F_EVAL,
    F_PUSH
  } fetch_e;

  typedef enum logic [1:0] {
    C_IDLE,
    C_REQ,
    C_WAIT
  } comp_e;

  localparam int unsigned N_W = LOG2_NMAX + 1;
  localparam int unsigned STATUS_W = $bits(job_status_e);
  localparam int unsigned JOB_W = RING_IDX_W + TAG_W + STATUS_W;
  localparam int unsigned SLOT_LSB = $clog2(RING_SLOT_BYTES);
  localparam int unsigned DESC_BEATS = 2;
  localparam logic [N_LOG2_W-1:0] BEAT_LOG2 = N_LOG2_W'($clog2(AXI_DATA_W));
  localparam int unsigned CHUNK_W = 32;
  localparam int unsigned CHUNKS = AXI_DATA_W / CHUNK_W;
  localparam int unsigned CHUNK_ONES_W = $clog2(CHUNK_W + 1);

  fetch_e                           state_q;
  logic        [    RING_IDX_W-1:0] fetch_q;
  logic        [    RING_IDX_W-1:0] head_q;
  logic        [         TAG_W-1:0] seq_q;
  logic        [    RING_IDX_W-1:0] slot_q;
  logic        [         TAG_W-1:0] tag_q;
  logic        [    RING_IDX_W-1:0] size_mask;
  logic                             desc_want;
  logic                             desc_hold_q;
  logic                             desc_beat_q;
  logic                             error_q;
  job_status_e                      status_q;
  logic        [$clog2(JOBS+1)-1:0] pending_q;
  logic                             info_ready;

  assign size_mask = RING_IDX_W'((1 << ring_i.size_log2) - 1);

  // ==========================================================================
  // Descriptor fields
  // ==========================================================================

  logic     [AXI_DATA_W-1:0] word_q;
  logic     [AXI_ADDR_W-1:0] frozen_addr_q;
  logic     [AXI_ADDR_W-1:0] map_addr_q;
  logic     [  N_LOG2_W-1:0] n_log2;
  logic     [       K_W-1:0] k;
  rr_mode_e                  mode;
  logic     [ CRC_LEN_W-1:0] crc_len;
  logic     [       E_W-1:0] e;
  logic                      n_ok;
  logic     [       N_W-1:0] n_size;
  logic                      format_ok;
  logic     [           3:0] frozen_beats;

  assign n_log2 = word_q[3:0];
  assign k = word_q[18:8];
  assign mode = rr_mode_e'(word_q[21:20]);
  assign crc_len = word_q[29:24];
  assign e = word_q[45:32];

  assign n_ok = n_log2 >= 4'(LOG2_NMIN) && n_log2 <= 4'(LOG2_NMAX);
  assign n_size = n_ok ? N_W'(1) << n_log2 : '0;
  assign frozen_beats = (n_log2 > BEAT_LOG2) ? 4'(1 << (n_log2 - BEAT_LOG2)) : 4'd1;
  assign format_ok = n_ok && crc_len <= CRC_LEN_W'(CRC_W) &&
                     k >= K_W'(crc_len) + 1'b1 && k <= K_W'(n_size) &&
                     e != '0 && e <= E_W'(EMAX) &&
                     mode inside {RR_REPEAT, RR_PUNCTURE, RR_SHORTEN} &&
                     !(mode == RR_REPEAT && e < E_W'(n_size)) &&
                     !(mode != RR_REPEAT && e > E_W'(n_size)) &&
                     frozen_addr_q[3:0] == '0 && map_addr_q[3:0] == '0;

  // ==========================================================================
  // Fetch sequencing
  // ==========================================================================

  logic                           fetch_take;
  logic                           frozen_beat;
  logic                           map_beat;
  subblock_map_t                  map_q;
  logic          [ SUBBLOCKS-1:0] seen_q;
  logic          [ SUBBLOCKS-1:0] seen_beat;
  logic                           map_half_q;
  logic          [FTAB_ROW_W-1:0] frozen_row_q;
  logic                           chunk_valid_q;
  logic          [       N_W-1:0] ones_q;
  logic          [AXI_DATA_W-1:0] frozen_mask;
  logic                           job_valid_q;
  logic                           push_take;
  logic                           info_push;

  // A descriptor request that the read port has not taken is presented
  // again in the next cycle, whatever the ring enable or TAIL do.
  assign desc_want = desc_hold_q || (ring_i.enable && fetch_q != ring_i.tail);
  assign fetch_take = state_q == F_IDLE && desc_want && rd_req_ready_i;
  assign map_beat = state_q == F_MAP && rd_valid_i;
  assign frozen_beat = state_q == F_FROZEN && rd_valid_i;
  assign rd_ready_o = state_q inside {F_DESC, F_MAP, F_FROZEN};
  assign push_take = job_valid_q && job_ready_i;
  assign info_push = state_q == F_PUSH && !job_valid_q && info_ready;

  always_comb begin
    seen_beat = '0;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      seen_beat[rd_data_i[8*b+:SUBBLOCK_W]] = 1'b1;
    end
  end

  always_comb begin
    frozen_mask = '1;
    if (n_log2 == 4'd5) frozen_mask = AXI_DATA_W'({32{1'b1}});
    else if (n_log2 == 4'd6) frozen_mask = AXI_DATA_W'({64{1'b1}});
  end

  // Frozen-set ones, counted per chunk
  logic [AXI_DATA_W-1:0]                   frozen_bits;
  logic [    CHUNKS-1:0][CHUNK_ONES_W-1:0] chunk_ones;
  logic [    CHUNKS-1:0][CHUNK_ONES_W-1:0] chunk_q;
  logic [       N_W-1:0]                   chunk_sum;

  assign frozen_bits = rd_data_i & frozen_mask;

  always_comb begin
    chunk_sum = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      chunk_sum = chunk_sum + N_W'(chunk_q[c]);
    end
  end

  always_comb begin
    for (int c = 0; c < CHUNKS; c++) begin
      chunk_ones[c] = CHUNK_ONES_W'($countones(frozen_bits[CHUNK_W*c+:CHUNK_W]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= F_IDLE;
      fetch_q       <= '0;
      seq_q         <= '0;
      desc_hold_q   <= 1'b0;
      slot_q        <= '0;
      tag_q         <= '0;
      desc_beat_q   <= 1'b0;
      error_q       <= 1'b0;
      status_q      <= JST_OK;
      seen_q        <= '0;
      map_half_q    <= 1'b0;
      frozen_row_q  <= '0;
      chunk_q       <= '0;
      chunk_valid_q <= 1'b0;
      ones_q        <= '0;
      job_valid_q   <= 1'b0;
    end else begin
      chunk_valid_q <= frozen_beat;
      desc_hold_q   <= state_q == F_IDLE && desc_want && !rd_req_ready_i;
      fetch_q       <= fetch_q & size_mask;
      if (frozen_beat) chunk_q <= chunk_ones;
      if (chunk_valid_q) begin
        ones_q <= ones_q + chunk_sum;
      end
      if (push_take) job_valid_q <= 1'b0;

      case (state_q)
        F_IDLE: begin
          if (fetch_take) begin
            fetch_q     <= (fetch_q + 1'b1) & size_mask;
            seq_q       <= seq_q + 1'b1;
            slot_q      <= fetch_q;
            tag_q       <= seq_q;
            desc_beat_q <= 1'b0;
            error_q     <= 1'b0;
            state_q     <= F_DESC;
          end
        end
        F_DESC: begin
          if (rd_valid_i) begin
            desc_beat_q <= 1'b1;
            error_q     <= error_q || rd_error_i;
            if (rd_last_i) state_q <= F_CHECK;
          end
        end
        F_CHECK: begin
          error_q <= 1'b0;
          if (error_q) begin
            status_q <= JST_DESC_BUS;
            state_q  <= F_PUSH;
          end else if (!format_ok) begin
            status_q <= JST_DESC_FORMAT;
            state_q  <= F_PUSH;
          end else begin
            status_q <= JST_OK;
            state_q  <= F_MAP_REQ;
          end
        end
        F_MAP_REQ: begin
          seen_q     <= '0;
          map_half_q <= 1'b0;
          if (rd_req_ready_i) state_q <= F_MAP;
        end
        F_MAP: begin
          if (map_beat) begin
            map_half_q <= 1'b1;
            seen_q     <= seen_q | seen_beat;
            error_q    <= error_q || rd_error_i;
            if (rd_last_i) state_q <= F_IDLE_WAIT;
          end
        end
        F_IDLE_WAIT: begin
          // The encoder reads the frozen table while it runs, so the
          // table is loaded only after every earlier job has left.
          if (error_q || !(&seen_q)) begin
            status_q <= JST_ENC_TABLE;
            state_q  <= F_PUSH;
          end else if (pending_q == '0) begin
            state_q <= F_FROZEN_REQ;
          end
        end
        F_FROZEN_REQ: begin
          frozen_row_q <= '0;
          ones_q       <= '0;
          if (rd_req_ready_i) state_q <= F_FROZEN;
        end
        F_FROZEN: begin
          if (frozen_beat) begin
            frozen_row_q <= frozen_row_q + 1'b1;
            error_q      <= error_q || rd_error_i;
            if (rd_last_i) state_q <= F_EVAL;
          end
        end
        F_EVAL: begin
          if (!chunk_valid_q) begin
            if (error_q || n_size - ones_q != N_W'(k)) status_q <= JST_ENC_TABLE;
            state_q <= F_PUSH;
          end
        end
        F_PUSH: begin
          if (!job_valid_q && info_ready) begin
            job_valid_q <= 1'b1;
            state_q     <= F_IDLE;
          end
        end
        default: state_q <= F_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == F_DESC && rd_valid_i) begin
      if (desc_beat_q) begin
        frozen_addr_q <= rd_data_i[39:0];
        map_addr_q    <= rd_data_i[103:64];
      end else begin
        word_q <= rd_data_i;
      end
    end
    if (map_beat) begin
      for (int b = 0; b < BEAT_BYTES; b++) begin
        map_q[BEAT_BYTES*map_half_q+b] <= rd_data_i[8*b+:SUBBLOCK_W];
      end
    end
  end

  always_comb begin
    rd_req_valid_o = 1'b0;
    rd_req_addr_o  = '0;
    rd_req_beats_o = '0;
    case (state_q)
      F_IDLE: begin
        rd_req_valid_o = desc_want;
        rd_req_addr_o  = ring_i.base + AXI_ADDR_W'({fetch_q, {SLOT_LSB{1'b0}}});
        rd_req_beats_o = 9'(DESC_BEATS);
      end
      F_MAP_REQ: begin
        rd_req_valid_o = 1'b1;
        rd_req_addr_o  = map_addr_q;
        rd_req_beats_o = 9'(MAP_BYTES / BEAT_BYTES);
      end
      F_FROZEN_REQ: begin
        rd_req_valid_o = 1'b1;
        rd_req_addr_o  = frozen_addr_q;
        rd_req_beats_o = 9'(frozen_beats);
      end
      default: ;
    endcase
  end

  assign ftab_wr_valid_o = frozen_beat;
  assign ftab_wr_addr_o  = frozen_row_q;
  assign ftab_wr_data_o  = rd_data_i;

  // ==========================================================================
  // Encoder job
  // ==========================================================================

  enc_job_t job_q;

  always_ff @(posedge clk_i) begin
    if (info_push) begin
      job_q.tag       <= tag_q;
      job_q.valid_job <= status_q == JST_OK;
      job_q.n_log2    <= n_log2;
      job_q.k         <= k;
      job_q.e         <= e;
      job_q.mode      <= mode;
      job_q.crc_len   <= crc_len;
      job_q.crc_poly  <= word_q[95:64];
      job_q.crc_init  <= word_q[127:96];
      job_q.id        <= word_q[63:48];
      job_q.map       <= map_q;
    end
  end

  assign job_valid_o = job_valid_q;
  assign job_o       = job_q;

  // Jobs in the encoder
  logic [JOB_W-1:0] info_head;
  logic             info_valid;
  logic             done_take;

  cfy_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOBS)
  ) u_info (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(info_push),
      .push_ready_o(info_ready),
      .push_data_i ({slot_q, tag_q, status_q}),
      .pop_valid_o (info_valid),
      .pop_ready_i (done_take),
      .pop_data_o  (info_head),
      .count_o     (pending_q)
  );

  // ==========================================================================
  // Completion
  // ==========================================================================

  comp_e                        comp_q;
  logic        [RING_IDX_W-1:0] comp_slot_q;
  logic        [     TAG_W-1:0] comp_tag_q;
  job_status_e                  comp_status_q;
  job_status_e                  info_status;

  assign info_status  = job_status_e'(info_head[STATUS_W-1:0]);
  assign done_ready_o = comp_q == C_IDLE && info_valid;
  assign done_take    = done_valid_i && done_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comp_q        <= C_IDLE;
      comp_slot_q   <= '0;
      comp_tag_q    <= '0;
      comp_status_q <= JST_OK;
      head_q        <= '0;
    end else begin
      head_q <= head_q & size_mask;
      case (comp_q)
        C_IDLE: begin
          if (done_take) begin
            comp_slot_q   <= info_head[JOB_W-1-:RING_IDX_W];
            comp_tag_q    <= info_head[STATUS_W+:TAG_W];
            comp_status_q <= (info_status != JST_OK) ? info_status : done_i.status;
            comp_q        <= C_REQ;
          end
        end
        C_REQ: begin
          if (stat_ready_i) comp_q <= C_WAIT;
        end
        C_WAIT: begin
          if (stat_done_i) begin
            head_q <= (head_q + 1'b1) & size_mask;
            comp_q <= C_IDLE;
          end
        end
        default: comp_q <= C_IDLE;
      endcase
    end
  end

  assign stat_valid_o  = comp_q == C_REQ;
  assign stat_slot_o   = comp_slot_q;
  assign stat_tag_o    = comp_tag_q;
  assign stat_status_o = comp_status_q;

  assign state_o.head  = head_q & size_mask;
  assign state_o.fetch = fetch_q & size_mask;
  assign state_o.seq   = seq_q;
  assign busy_o        = state_q != F_IDLE || desc_hold_q || head_q != fetch_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  // reserved descriptor bits
  logic reserved_unused;
  assign reserved_unused = ^{word_q[31:30], word_q[23:22], word_q[19], word_q[7:4], word_q[47:46],
                             rd_data_i[127:104], rd_data_i[63:40], done_i.tag};

  `CFY_ASSERT_STABLE_HS(a_job_hs, job_valid_o, job_ready_i, job_o)
  `CFY_ASSERT_STABLE_HS(a_stat_hs, stat_valid_o, stat_ready_i, {stat_slot_o, stat_tag_o,
                                                                stat_status_o})
  `CFY_ASSERT_NEVER(a_done_tag, done_take && done_i.tag != info_head[STATUS_W+:TAG_W])
  `CFY_ASSERT_NEVER(a_ftab_busy, ftab_wr_valid_o && pending_q != '0)
  `CFY_ASSERT_NEVER(a_push_untracked, push_take && pending_q == '0)
  `CFY_ASSERT_STABLE_HS(a_req_hs, rd_req_valid_o, rd_req_ready_i, {state_q, rd_req_addr_o,
                                                                   rd_req_beats_o})
  `CFY_ASSERT(a_fetch_range, $stable(ring_i.size_log2) |-> (fetch_q & ~size_mask) == '0)
  `CFY_ASSERT(a_head_range, $stable(ring_i.size_log2) |-> (head_q & ~size_mask) == '0)
  `CFY_ASSERT_NEVER(a_desc_outside, fetch_take && (fetch_q & ~size_mask) != '0)
  `CFY_ASSERT_NEVER(a_stat_outside, stat_valid_o && (stat_slot_o & ~size_mask) != '0)
  `CFY_ASSERT_KNOWN(a_ctrl_known, {state_q, comp_q, rd_req_valid_o, job_valid_o, stat_valid_o})

endmodule
