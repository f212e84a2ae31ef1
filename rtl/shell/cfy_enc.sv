// ============================================================================
// cfy_enc.sv : transmit polar encoder
// ============================================================================

`include "cfy_assert.svh"

module cfy_enc
  import cfy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [ENC_TDATA_W-1:0] s_enc_tdata_i,
    input  logic [ENC_TKEEP_W-1:0] s_enc_tkeep_i,
    input  logic                   s_enc_tlast_i,
    input  logic                   s_enc_tvalid_i,
    output logic                   s_enc_tready_o,

    output logic [ENC_TDATA_W-1:0] m_enc_tdata_o,
    output logic [ENC_TKEEP_W-1:0] m_enc_tkeep_o,
    output logic                   m_enc_tlast_o,
    output logic                   m_enc_tvalid_o,
    input  logic                   m_enc_tready_i,

    input logic                  ftab_wr_valid_i,
    input logic [FTAB_ROW_W-1:0] ftab_wr_addr_i,
    input logic [AXI_DATA_W-1:0] ftab_wr_data_i,

    input  logic     job_valid_i,
    output logic     job_ready_o,
    input  enc_job_t job_i,

    output logic      done_valid_o,
    input  logic      done_ready_i,
    output enc_done_t done_o
);

  localparam int unsigned PAYLOAD_BEATS = NMAX / ENC_TDATA_W;
  localparam int unsigned BYTE_COUNT_W = 8;
  localparam int unsigned CRC_STEP = 8;
  localparam int unsigned CRC_CHUNKS = NMAX / CRC_STEP;
  localparam int unsigned FIELD_STEP = 16;
  localparam int unsigned FIELD_CHUNKS = NMAX / FIELD_STEP;
  localparam int unsigned SPAN = 3 * FIELD_STEP;

  typedef enum logic [3:0] {
    ST_IDLE      = 4'd0,
    ST_INPUT     = 4'd1,
    ST_CRC_FETCH = 4'd2,
    ST_CRC       = 4'd3,
    ST_CRC_FIELD = 4'd4,
    ST_CRC_PUT   = 4'd5,
    ST_TRANSFORM = 4'd6,
    ST_MATCH     = 4'd7,
    ST_DRAIN     = 4'd8,
    ST_DONE      = 4'd9
  } state_e;

  state_e                                state_q;
  enc_job_t                              job_q;
  job_status_e                           status_q;
  logic        [               NMAX-1:0] info_q;
  logic        [               NMAX-1:0] frozen_q;
  logic        [       BYTE_COUNT_W-1:0] bytes_q;
  logic        [$clog2(PAYLOAD_BEATS):0] in_beat_q;
  logic        [                K_W-1:0] payload_bits_q;
  logic        [ $clog2(CRC_CHUNKS)-1:0] crc_chunk_q;
  logic        [           CRC_STEP-1:0] crc_bits_q;
  logic        [                K_W-1:0] crc_left_q;
  logic        [              CRC_W-1:0] crc_q;
  logic        [              CRC_W-1:0] poly_q;
  logic        [              CRC_W-1:0] field_q;
  logic        [              CRC_W-1:0] crc_mask;
  logic        [              CRC_W-1:0] poly_aligned;
  logic        [              CRC_W-1:0] init_aligned;


  // Payload length K - c
  logic                                  unused_k;
  assign unused_k = ^job_q.k;

  // ==========================================================================
  // Frozen-set table
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (ftab_wr_valid_i) frozen_q[ftab_wr_addr_i*AXI_DATA_W+:AXI_DATA_W] <= ftab_wr_data_i;
  end

  // ==========================================================================
  // Payload intake
  // ==========================================================================

  logic                    in_take;
  logic [ ENC_TDATA_W-1:0] in_bits;
  logic [  BYTE_COUNT_W:0] bytes_sum;
  logic [BYTE_COUNT_W-1:0] bytes_expected;

  assign s_enc_tready_o = (state_q == ST_INPUT);
  assign in_take        = s_enc_tvalid_i && s_enc_tready_o;

  // Bits past K - c are dropped here, so a nonzero pad never reaches the CRC.
  always_comb begin
    for (int j = 0; j < ENC_TDATA_W; j++) begin
      in_bits[j] = s_enc_tdata_i[j] && s_enc_tkeep_i[j/8] &&
                   (32'(in_beat_q) * ENC_TDATA_W + 32'(j) < 32'(payload_bits_q));
    end
  end

  assign bytes_sum = (BYTE_COUNT_W + 1)'(bytes_q) + (BYTE_COUNT_W + 1)'($countones(s_enc_tkeep_i));
  assign bytes_expected = BYTE_COUNT_W'((32'(payload_bits_q) + 7) >> 3);

  // ==========================================================================
  // CRC, 8 payload bits per cycle
  // ==========================================================================

  // The register is kept left-aligned in 32 bits, so its top bit is the
  // feedback bit for every CRC length.
  assign crc_mask = CRC_W'((64'(1) << job_q.crc_len) - 1);
  assign poly_aligned = CRC_W'((64'(job_q.crc_poly & crc_mask) << CRC_W) >> job_q.crc_len);
  assign init_aligned = CRC_W'((64'(job_q.crc_init & crc_mask) << CRC_W) >> job_q.crc_len);

  // Every step of the chunk is computed, and the count of payload bits left
  // picks the result, so no step waits on a length compare.
  logic [CRC_STEP:0][CRC_W-1:0] crc_steps;
  logic [ CRC_W-1:0]            crc_next;
  logic                         crc_final;

  assign crc_steps[0] = crc_q;

  for (genvar i = 0; i < CRC_STEP; i++) begin : g_crc_step
    logic feedback;
    assign feedback       = crc_bits_q[i] ^ crc_steps[i][CRC_W-1];
    assign crc_steps[i+1] = {crc_steps[i][CRC_W-2:0], 1'b0} ^ (feedback ? poly_q : '0);
  end

  assign crc_final = crc_left_q <= K_W'(CRC_STEP);
  assign crc_next  = crc_final ? crc_steps[crc_left_q[$clog2(CRC_STEP):0]] : crc_steps[CRC_STEP];

  // ==========================================================================
  // CRC insertion with identifier mask
  // ==========================================================================

  logic [CRC_W-1:0] crc_field;
  logic [ NMAX-1:0] info_with_crc;

  always_comb begin
    for (int j = 0; j < CRC_W; j++) begin
      int id_bit;
      id_bit = 32'(job_q.crc_len) - 1 - j;
      crc_field[j] = 1'b0;
      if (j < 32'(job_q.crc_len)) begin
        crc_field[j] = crc_q[CRC_W-1-j];
        if (id_bit < ID_W) crc_field[j] = crc_field[j] ^ job_q.id[id_bit];
      end
    end
  end

  // The field is written into the three 16-bit chunks from K - c on. The
  // transform starts in the same cycle and reads the information bits only
  // from the next cycle, after this write.
  always_comb begin
    logic [$clog2(FIELD_CHUNKS)-1:0] base_chunk;
    logic [                SPAN-1:0] span_bits;
    logic [                SPAN-1:0] span_mask;
    base_chunk    = payload_bits_q[POS_W-1:$clog2(FIELD_STEP)];
    span_bits     = SPAN'(field_q) << payload_bits_q[$clog2(FIELD_STEP)-1:0];
    span_mask     = SPAN'(crc_mask) << payload_bits_q[$clog2(FIELD_STEP)-1:0];
    info_with_crc = info_q;
    for (int c = 0; c < FIELD_CHUNKS; c++) begin
      for (int t = 0; t < 3; t++) begin
        if (32'(base_chunk) + t == c) begin
          info_with_crc[c*FIELD_STEP+:FIELD_STEP] =
              (info_q[c*FIELD_STEP+:FIELD_STEP] & ~span_mask[t*FIELD_STEP+:FIELD_STEP]) |
              span_bits[t*FIELD_STEP+:FIELD_STEP];
        end
      end
    end
  end

  // ==========================================================================
  // Transform and rate matching
  // ==========================================================================

  logic                   transform_done;
  logic [       NMAX-1:0] code;
  logic                   match_busy;
  logic                   beat_valid;
  logic                   beat_ready;
  logic [ENC_TDATA_W-1:0] beat_data;
  logic [ENC_TKEEP_W-1:0] beat_keep;
  logic                   beat_last;

  cfy_enc_transform u_transform (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (state_q == ST_CRC_PUT),
      .n_log2_i(job_q.n_log2),
      .info_i  (info_q),
      .frozen_i(frozen_q),
      .done_o  (transform_done),
      .code_o  (code)
  );

  cfy_enc_match u_match (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (transform_done),
      .n_log2_i    (job_q.n_log2),
      .e_i         (job_q.e),
      .mode_i      (job_q.mode),
      .map_i       (job_q.map),
      .code_i      (code),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready),
      .beat_data_o (beat_data),
      .beat_keep_o (beat_keep),
      .beat_last_o (beat_last),
      .busy_o      (match_busy)
  );

  typedef struct packed {
    logic [ENC_TDATA_W-1:0] data;
    logic [ENC_TKEEP_W-1:0] keep;
    logic                   last;
  } code_beat_t;

  code_beat_t out_beat;

  cfy_skid #(
      .T(code_beat_t)
  ) u_out_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_valid),
      .in_ready_o (beat_ready),
      .in_data_i  ({beat_data, beat_keep, beat_last}),
      .out_valid_o(m_enc_tvalid_o),
      .out_ready_i(m_enc_tready_i),
      .out_data_o (out_beat)
  );

  assign m_enc_tdata_o = out_beat.data;
  assign m_enc_tkeep_o = out_beat.keep;
  assign m_enc_tlast_o = out_beat.last;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  // No job before the first edge after reset
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // CRC datapath
  always_ff @(posedge clk_i) begin
    if (state_q == ST_INPUT && in_take && s_enc_tlast_i) begin
      crc_q  <= init_aligned;
      poly_q <= poly_aligned;
    end
    if (state_q inside {ST_CRC_FETCH, ST_CRC}) crc_bits_q <= info_q[crc_chunk_q*CRC_STEP+:CRC_STEP];
    if (state_q == ST_CRC) crc_q <= crc_next;
    if (state_q == ST_CRC_FIELD) field_q <= crc_field;
  end

  assign job_ready_o  = (state_q == ST_IDLE) && run_q;
  assign done_valid_o = (state_q == ST_DONE);
  assign done_o       = '{tag: job_q.tag, status: status_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ST_IDLE;
      status_q    <= JST_OK;
      bytes_q     <= '0;
      in_beat_q   <= '0;
      crc_chunk_q <= '0;
      crc_left_q  <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (job_valid_i && job_ready_o) begin
            state_q   <= ST_INPUT;
            status_q  <= job_i.valid_job ? JST_OK : JST_ENC_TABLE;
            bytes_q   <= '0;
            in_beat_q <= '0;
          end
        end
        ST_INPUT: begin
          if (in_take) begin
            bytes_q <= bytes_sum[BYTE_COUNT_W] ? '1 : bytes_sum[BYTE_COUNT_W-1:0];
            if (!in_beat_q[$clog2(PAYLOAD_BEATS)]) in_beat_q <= in_beat_q + 1'b1;
            if (s_enc_tlast_i) begin
              crc_chunk_q <= '0;
              crc_left_q  <= payload_bits_q;
              if (!job_q.valid_job) begin
                state_q <= ST_DONE;
              end else if (bytes_sum != (BYTE_COUNT_W + 1)'(bytes_expected)) begin
                status_q <= JST_ENC_LENGTH;
                state_q  <= ST_DONE;
              end else begin
                state_q <= ST_CRC_FETCH;
              end
            end
          end
        end
        ST_CRC_FETCH: begin
          crc_chunk_q <= crc_chunk_q + 1'b1;
          state_q     <= ST_CRC;
        end
        ST_CRC: begin
          crc_chunk_q <= crc_chunk_q + 1'b1;
          crc_left_q  <= crc_left_q - K_W'(CRC_STEP);
          if (crc_final) state_q <= ST_CRC_FIELD;
        end
        ST_CRC_FIELD: begin
          state_q <= ST_CRC_PUT;
        end
        ST_CRC_PUT: begin
          state_q <= ST_TRANSFORM;
        end
        ST_TRANSFORM: begin
          if (transform_done) state_q <= ST_MATCH;
        end
        ST_MATCH: begin
          if (!match_busy) state_q <= ST_DRAIN;
        end
        ST_DRAIN: begin
          if (!m_enc_tvalid_o) state_q <= ST_DONE;
        end
        ST_DONE: begin
          if (done_ready_i) state_q <= ST_IDLE;
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_valid_i && job_ready_o) begin
      job_q          <= job_i;
      payload_bits_q <= job_i.k - K_W'(job_i.crc_len);
      info_q         <= '0;
    end else if (in_take && !in_beat_q[$clog2(PAYLOAD_BEATS)]) begin
      info_q[in_beat_q[$clog2(PAYLOAD_BEATS)-1:0]*ENC_TDATA_W+:ENC_TDATA_W] <= in_bits;
    end else if (state_q == ST_CRC_PUT) begin
      info_q <= info_with_crc;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ASSERT_CLK(
      a_idle_in_reset, clk_i, 1'b1,
      !rst_ni ##1 !rst_ni |-> !s_enc_tready_o && !m_enc_tvalid_o && !job_ready_o && !done_valid_o)
  `CFY_ASSERT_STABLE_HS(a_job_hs, job_valid_i, job_ready_o, job_i)
  `CFY_ASSERT_STABLE_HS(a_done_hs, done_valid_o, done_ready_i, done_o)
  `CFY_ASSERT_STABLE_HS(a_in_hs, s_enc_tvalid_i, s_enc_tready_o, {s_enc_tdata_i, s_enc_tkeep_i,
                                                                  s_enc_tlast_i})
  `CFY_ASSERT_STABLE_HS(a_out_hs, m_enc_tvalid_o, m_enc_tready_i, {m_enc_tdata_o, m_enc_tkeep_o,
                                                                   m_enc_tlast_o})
  `CFY_ASSERT_NEVER(a_table_write_in_job, ftab_wr_valid_i && !(state_q inside {ST_IDLE, ST_DONE}))
  `CFY_ASSERT(
      a_job_sizes,
      job_valid_i && job_i.valid_job |-> job_i.n_log2 >= N_LOG2_W'(LOG2_NMIN) && job_i.n_log2 <= N_LOG2_W'(LOG2_NMAX) && job_i.e != '0 && 32'(job_i.crc_len) <= CRC_W)
  `CFY_ASSERT_KNOWN(a_ctrl_known, {s_enc_tready_o, m_enc_tvalid_o, job_ready_o, done_valid_o})
  `CFY_COVER(
      c_length_error,
      state_q == ST_INPUT && in_take && s_enc_tlast_i && status_q == JST_OK && bytes_sum != (BYTE_COUNT_W + 1)'(bytes_expected))
  `CFY_COVER(c_output_stall, m_enc_tvalid_o && !m_enc_tready_i)

endmodule
