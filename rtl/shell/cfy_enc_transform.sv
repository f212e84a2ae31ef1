// ============================================================================
// cfy_enc_transform.sv : bit placement and polar butterflies
// ============================================================================

`include "cfy_assert.svh"

module cfy_enc_transform
  import cfy_pkg::*;
#(
    localparam int unsigned CHUNK   = 16,
    localparam int unsigned CHUNKS  = NMAX / CHUNK,
    localparam int unsigned CHUNK_W = $clog2(CHUNKS),
    localparam int unsigned PAIRS   = LOG2_NMAX / 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                start_i,
    input logic [N_LOG2_W-1:0] n_log2_i,
    input logic [    NMAX-1:0] info_i,
    input logic [    NMAX-1:0] frozen_i,

    output logic            done_o,
    output logic [NMAX-1:0] code_o
);

  typedef enum logic [1:0] {
    ST_IDLE      = 2'd0,
    ST_PLACE     = 2'd1,
    ST_SETTLE    = 2'd2,
    ST_BUTTERFLY = 2'd3
  } state_e;

  localparam int unsigned PAIR_W = $clog2(PAIRS);
  localparam int unsigned BIT_OFS_W = $clog2(CHUNK);

  state_e               state_q;
  logic   [CHUNK_W-1:0] chunk_q;
  logic   [CHUNK_W-1:0] last_chunk_q;
  logic   [  POS_W-1:0] info_ptr_q;
  logic   [ PAIR_W-1:0] pair_q;
  logic                 done_q;
  logic   [   NMAX-1:0] word_q;
  logic   [   NMAX-1:0] word_d;

  // ==========================================================================
  // Placement, stage 0: frozen-set fetch
  // ==========================================================================

  logic                 fetch_valid_q;
  logic   [CHUNK_W-1:0] fetch_chunk_q;
  logic   [  CHUNK-1:0] fetch_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fetch_valid_q <= 1'b0;
    else fetch_valid_q <= (state_q == ST_PLACE);
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_PLACE) begin
      fetch_chunk_q <= chunk_q;
      fetch_open_q  <= ~frozen_i[chunk_q*CHUNK+:CHUNK];
    end
  end

  // ==========================================================================
  // Placement, stage 1: window fetch
  // ==========================================================================

  // Chunk c takes the next information bits in order at its non-frozen
  // positions. Stage 1 takes 32 bits around the information pointer and
  // advances the pointer, stage 2 shifts and scatters them one cycle later.
  logic [  CHUNK-1:0]                chunk_open;
  logic [2*CHUNK-1:0]                window_pair;
  logic [BIT_OFS_W:0]                open_count;

  logic [  CHUNK-1:0][BIT_OFS_W-1:0] chunk_rank;

  always_comb begin
    logic [CHUNK_W-1:0] low_chunk;

    chunk_open = fetch_open_q;
    for (int t = 0; t < CHUNK; t++) begin
      chunk_rank[t] = BIT_OFS_W'($countones(chunk_open & CHUNK'((32'(1) << t) - 1)));
    end
    open_count = (BIT_OFS_W + 1)'($countones(chunk_open));
    low_chunk = info_ptr_q[POS_W-1:BIT_OFS_W];
    window_pair[CHUNK-1:0] = info_i[low_chunk*CHUNK+:CHUNK];
    if (low_chunk == CHUNK_W'(CHUNKS - 1)) window_pair[2*CHUNK-1:CHUNK] = '0;
    else window_pair[2*CHUNK-1:CHUNK] = info_i[(32'(low_chunk)+1)*CHUNK+:CHUNK];
  end

  logic                                place_valid_q;
  logic [  CHUNK_W-1:0]                place_chunk_q;
  logic [    CHUNK-1:0]                place_open_q;
  logic [    CHUNK-1:0][BIT_OFS_W-1:0] place_rank_q;
  logic [  2*CHUNK-1:0]                place_pair_q;
  logic [BIT_OFS_W-1:0]                place_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) place_valid_q <= 1'b0;
    else place_valid_q <= fetch_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (fetch_valid_q) begin
      place_chunk_q  <= fetch_chunk_q;
      place_open_q   <= chunk_open;
      place_rank_q   <= chunk_rank;
      place_pair_q   <= window_pair;
      place_offset_q <= info_ptr_q[BIT_OFS_W-1:0];
    end
  end

  // ==========================================================================
  // Placement, stage 2: scatter
  // ==========================================================================

  logic [CHUNK-1:0] window;
  logic [CHUNK-1:0] chunk_bits;

  always_comb begin
    window = CHUNK'(place_pair_q >> place_offset_q);
    for (int t = 0; t < CHUNK; t++) begin
      chunk_bits[t] = place_open_q[t] && window[place_rank_q[t]];
    end
  end

  // ==========================================================================
  // Two butterfly stages per cycle
  // ==========================================================================

  logic [PAIRS-1:0][NMAX-1:0] first_stage;
  logic [PAIRS-1:0][NMAX-1:0] second_stage;
  logic [ NMAX-1:0]           stage_pair;

  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    localparam int unsigned SPAN_LOW = 1 << (2 * p);
    localparam int unsigned SPAN_HIGH = 1 << (2 * p + 1);
    for (genvar i = 0; i < NMAX; i++) begin : g_bit
      if ((i & SPAN_LOW) == 0) begin : g_low_xor
        assign first_stage[p][i] = word_q[i] ^ word_q[i+SPAN_LOW];
      end else begin : g_low_pass
        assign first_stage[p][i] = word_q[i];
      end
      if ((i & SPAN_HIGH) == 0) begin : g_high_xor
        assign second_stage[p][i] = first_stage[p][i] ^ first_stage[p][i+SPAN_HIGH];
      end else begin : g_high_pass
        assign second_stage[p][i] = first_stage[p][i];
      end
    end
  end

  assign stage_pair = second_stage[pair_q];

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always_comb begin
    word_d = word_q;
    if (start_i) begin
      word_d = '0;
    end else if (place_valid_q) begin
      word_d[place_chunk_q*CHUNK+:CHUNK] = chunk_bits;
    end else if (state_q == ST_BUTTERFLY) begin
      word_d = stage_pair;
    end
  end

  always_ff @(posedge clk_i) begin
    word_q <= word_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      chunk_q      <= '0;
      last_chunk_q <= '0;
      info_ptr_q   <= '0;
      pair_q       <= '0;
      done_q       <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (fetch_valid_q) info_ptr_q <= info_ptr_q + POS_W'(open_count);
      case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q      <= ST_PLACE;
            chunk_q      <= '0;
            last_chunk_q <= CHUNK_W'(((32'(1) << n_log2_i) >> $clog2(CHUNK)) - 1);
            info_ptr_q   <= '0;
          end
        end
        ST_PLACE: begin
          chunk_q <= chunk_q + 1'b1;
          if (chunk_q == last_chunk_q) state_q <= ST_SETTLE;
        end
        ST_SETTLE: begin
          if (!fetch_valid_q && !place_valid_q) begin
            state_q <= ST_BUTTERFLY;
            pair_q  <= '0;
          end
        end
        ST_BUTTERFLY: begin
          pair_q <= pair_q + 1'b1;
          if (pair_q == PAIR_W'(PAIRS - 1)) begin
            state_q <= ST_IDLE;
            done_q  <= 1'b1;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign done_o = done_q;
  assign code_o = word_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ASSERT_NEVER(a_start_busy, start_i && state_q != ST_IDLE)
  `CFY_ASSERT(a_n_range,
              start_i |-> n_log2_i >= N_LOG2_W'(LOG2_NMIN) && n_log2_i <= N_LOG2_W'(LOG2_NMAX))
  `CFY_ASSERT_KNOWN(a_ctrl_known, {state_q, done_o})
  `CFY_ASSERT_NEVER(a_scatter_in_butterfly, place_valid_q && state_q == ST_BUTTERFLY)
  `CFY_COVER(c_full_chunk, fetch_valid_q && 32'(open_count) == CHUNK)

endmodule
