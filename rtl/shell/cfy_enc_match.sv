// ============================================================================
// cfy_enc_match.sv : encoder rate matching through the sub-block map
// ============================================================================

`include "cfy_assert.svh"

module cfy_enc_match
  import cfy_pkg::*;
#(
    localparam int unsigned WORDS  = NMAX / ENC_TDATA_W,
    localparam int unsigned WORD_W = $clog2(WORDS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                         start_i,
    input logic          [N_LOG2_W-1:0] n_log2_i,
    input logic          [     E_W-1:0] e_i,
    input rr_mode_e                     mode_i,
    input subblock_map_t                map_i,
    input logic          [    NMAX-1:0] code_i,

    output logic                   beat_valid_o,
    input  logic                   beat_ready_i,
    output logic [ENC_TDATA_W-1:0] beat_data_o,
    output logic [ENC_TKEEP_W-1:0] beat_keep_o,
    output logic                   beat_last_o,

    output logic busy_o
);

  typedef enum logic [1:0] {
    ST_IDLE    = 2'd0,
    ST_PERMUTE = 2'd1,
    ST_SETTLE  = 2'd2,
    ST_EMIT    = 2'd3
  } state_e;

  localparam int unsigned SHIFTS = LOG2_NMAX - LOG2_NMIN + 1;
  localparam int unsigned BLOCK_MAX = NMAX / SUBBLOCKS;

  state_e                                  state_q;
  logic          [         SUBBLOCK_W-1:0] block_q;
  logic          [           N_LOG2_W-1:0] shift_q;
  logic                                    tiny_q;
  rr_mode_e                                mode_q;
  logic          [                E_W-1:0] remain_q;
  logic          [               WORD_W:0] word_q;
  logic          [               WORD_W:0] word_wrap_q;
  logic          [$clog2(ENC_TDATA_W)-1:0] bit_offset_q;
  subblock_map_t                           map_q;
  logic          [               NMAX-1:0] buffer_q;
  logic          [               NMAX-1:0] buffer_d;

  // ==========================================================================
  // Sub-block copy
  // ==========================================================================

  // Sub-block j of the circular buffer is codeword sub-block order[j]. The
  // map entry is looked up one cycle ahead of the copy.
  logic                                    copy_valid_q;
  logic          [         SUBBLOCK_W-1:0] copy_block_q;
  logic          [         SUBBLOCK_W-1:0] copy_source_q;
  logic          [          BLOCK_MAX-1:0] segment;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) copy_valid_q <= 1'b0;
    else copy_valid_q <= (state_q == ST_PERMUTE);
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_PERMUTE) begin
      copy_block_q  <= block_q;
      copy_source_q <= map_q[block_q];
    end
  end

  always_comb begin
    segment = '0;
    for (int s = 0; s < SHIFTS; s++) begin
      if (shift_q == N_LOG2_W'(s)) begin
        for (int t = 0; t < (1 << s); t++) begin
          segment[t] = code_i[(32'(copy_source_q)<<s)+32'(t)];
        end
      end
    end
  end

  always_comb begin
    buffer_d = buffer_q;
    if (copy_valid_q) begin
      for (int i = 0; i < NMAX; i++) begin
        if ((i >> shift_q) == 32'(copy_block_q)) begin
          buffer_d[i] = segment[i&((1<<shift_q)-1)];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    buffer_q <= buffer_d;
  end

  // ==========================================================================
  // Output beats, stage 1: word fetch
  // ==========================================================================

  // The two buffer words of a beat, its data mask and its keep are
  // registered here. Stage 2 only shifts and masks.
  logic                     fetch_take;
  logic                     fetch_valid_q;
  logic [2*ENC_TDATA_W-1:0] fetch_pair_q;
  logic [  ENC_TDATA_W-1:0] fetch_mask_q;
  logic [  ENC_TKEEP_W-1:0] fetch_keep_q;
  logic                     fetch_last_q;
  logic [2*ENC_TDATA_W-1:0] window_pair;
  logic                     final_beat;
  logic [  ENC_TDATA_W-1:0] data_mask;
  logic [  ENC_TKEEP_W-1:0] keep;

  assign fetch_take = (state_q == ST_EMIT) && (!fetch_valid_q || beat_ready_i);

  always_comb begin
    window_pair[ENC_TDATA_W-1:0] = buffer_q[32'(word_q[WORD_W-1:0])*ENC_TDATA_W+:ENC_TDATA_W];
    if (word_q[WORD_W-1:0] == WORD_W'(WORDS - 1) || word_q[WORD_W]) begin
      window_pair[2*ENC_TDATA_W-1:ENC_TDATA_W] = '0;
    end else begin
      window_pair[2*ENC_TDATA_W-1:ENC_TDATA_W] =
          buffer_q[(32'(word_q[WORD_W-1:0])+1)*ENC_TDATA_W+:ENC_TDATA_W];
    end

    // N = 32 in repetition fills a beat with two copies of the buffer.
    if (tiny_q && mode_q == RR_REPEAT) begin
      window_pair[ENC_TDATA_W-1:0] = {buffer_q[NMIN-1:0], buffer_q[NMIN-1:0]};
    end

    final_beat = remain_q <= E_W'(ENC_TDATA_W);
    data_mask  = '1;
    keep       = '1;
    if (final_beat) begin
      for (int j = 0; j < ENC_TDATA_W; j++) data_mask[j] = E_W'(j) < remain_q;
      for (int j = 0; j < ENC_TKEEP_W; j++) keep[j] = E_W'(8 * j) < remain_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fetch_valid_q <= 1'b0;
    else if (fetch_take) fetch_valid_q <= 1'b1;
    else if (beat_ready_i) fetch_valid_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (fetch_take) begin
      fetch_pair_q <= window_pair;
      fetch_mask_q <= data_mask;
      fetch_keep_q <= keep;
      fetch_last_q <= final_beat;
    end
  end

  // ==========================================================================
  // Output beats, stage 2: alignment
  // ==========================================================================

  assign beat_valid_o = fetch_valid_q;
  assign beat_data_o  = ENC_TDATA_W'(fetch_pair_q >> bit_offset_q) & fetch_mask_q;
  assign beat_keep_o  = fetch_keep_q;
  assign beat_last_o  = fetch_last_q;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  logic [POS_W:0] n_value;
  logic [POS_W:0] skipped;

  assign n_value = (POS_W + 1)'(1) << n_log2_i;
  assign skipped = (mode_i == RR_PUNCTURE) ? n_value - (POS_W + 1)'(e_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      block_q      <= '0;
      shift_q      <= '0;
      tiny_q       <= 1'b0;
      mode_q       <= RR_REPEAT;
      remain_q     <= '0;
      word_q       <= '0;
      word_wrap_q  <= '0;
      bit_offset_q <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q      <= ST_PERMUTE;
            block_q      <= '0;
            shift_q      <= n_log2_i - N_LOG2_W'(LOG2_NMIN);
            tiny_q       <= (n_log2_i == N_LOG2_W'(LOG2_NMIN));
            mode_q       <= mode_i;
            remain_q     <= e_i;
            word_q       <= (WORD_W + 1)'(skipped >> $clog2(ENC_TDATA_W));
            bit_offset_q <= skipped[$clog2(ENC_TDATA_W)-1:0];
            word_wrap_q  <= (WORD_W + 1)'(n_value >> $clog2(ENC_TDATA_W));
          end
        end
        ST_PERMUTE: begin
          block_q <= block_q + 1'b1;
          if (block_q == SUBBLOCK_W'(SUBBLOCKS - 1)) state_q <= ST_SETTLE;
        end
        ST_SETTLE: begin
          state_q <= ST_EMIT;
        end
        ST_EMIT: begin
          if (fetch_take) begin
            remain_q <= remain_q - E_W'(ENC_TDATA_W);
            word_q   <= word_q + 1'b1;
            if (mode_q == RR_REPEAT && word_q + 1'b1 == word_wrap_q) word_q <= '0;
            if (final_beat) state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_IDLE && start_i) map_q <= map_i;
  end

  assign busy_o = (state_q != ST_IDLE) || fetch_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ASSERT_NEVER(a_start_busy, start_i && busy_o)
  `CFY_ASSERT(a_start_e, start_i |-> e_i != '0)
  `CFY_ASSERT_STABLE_HS(a_beat_hs, beat_valid_o, beat_ready_i, {beat_data_o, beat_keep_o,
                                                                beat_last_o})
  `CFY_ASSERT_KNOWN(a_ctrl_known, {state_q, beat_valid_o, busy_o})

endmodule
