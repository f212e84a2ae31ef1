// ============================================================================
// cfy_crc.sv : per-path CRC, final selection and early termination
// ============================================================================

`include "cfy_assert.svh"

// A symbol's CRC update is registered in the cycle after its surv_valid_i,
// and the selection follows three cycles after the last symbol or after the
// last CRC update of a node that ends the codeword.
module cfy_crc
  import cfy_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       cand_start_i,
    input  core_cfg_t                  cfg_i,
    input  logic                       surv_valid_i,
    input  survivor_t   [    LMAX-1:0] surv_i,
    input  sym_info_t                  surv_info_i,
    input  pm_t         [    LMAX-1:0] pm_i,
    input  logic        [OFFSET_W-1:0] offset_i,
    input  logic                       stage_valid_i,
    input  node_stage_t                stage_i,
    output logic                       stage_crc_taken_o,
    output logic                       early_term_o,
    output logic        [OFFSET_W-1:0] early_term_offset_o,
    output logic                       sel_valid_o,
    output logic        [  SLOT_W-1:0] sel_position_o,
    output logic                       sel_pass_o
);

  localparam int unsigned REM_W = K_W + 2;
  localparam int unsigned ID_INDEX_W = $clog2(ID_W);

  typedef logic [CRC_W-1:0] crc_t;
  typedef logic signed [REM_W-1:0] rem_t;

  // The register is kept MSB-aligned (r << (32 - c)), so the feedback bit is
  // always bit 31 and a zero-length CRC stays zero.
  function automatic crc_t crc_step(crc_t state, logic data_bit, crc_t poly);
    crc_t next;
    next = state << 1;
    if (data_bit ^ state[CRC_W-1]) next = next ^ poly;
    return next;
  endfunction

  // ==========================================================================
  // Candidate constants
  // ==========================================================================

  crc_t poly_q;
  crc_t init_aligned;
  crc_t poly_aligned;
  logic [CRC_LEN_W-1:0] crc_len_q;

  always_comb begin
    if (cfg_i.crc_len == '0) begin
      poly_aligned = '0;
      init_aligned = '0;
    end else begin
      poly_aligned = cfg_i.crc_poly << (CRC_W - 32'(cfg_i.crc_len));
      init_aligned = cfg_i.crc_init << (CRC_W - 32'(cfg_i.crc_len));
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_start_i) begin
      poly_q    <= poly_aligned;
      crc_len_q <= cfg_i.crc_len;
    end
  end

  // ==========================================================================
  // Shift table of the node update
  // ==========================================================================

  // power_q[i] is x^(32+i) mod the aligned generator, the register after i+1
  // zero-input steps from bit 31 alone. Each group of four is one step chain
  // from the last entry of the group below, so the table settles in
  // TABLE_GROUPS cycles after poly_q and is ready long before the first node
  // end of a candidate.
  localparam int unsigned CHUNK = 16;
  localparam int unsigned CHUNK_W = $clog2(CHUNK + 1);
  localparam int unsigned TABLE_STEPS = 4;
  localparam int unsigned TABLE_GROUPS = CHUNK / TABLE_STEPS;
  localparam int unsigned TABLE_WAIT_W = $clog2(TABLE_GROUPS + 2);

  crc_t [       CHUNK-1:0] power_q;
  logic [TABLE_WAIT_W-1:0] table_wait_q;
  logic                    table_ready;

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < TABLE_GROUPS; g++) begin
      crc_t value;
      value = (g == 0) ? poly_q : crc_step(power_q[g*TABLE_STEPS-1], 1'b0, poly_q);
      for (int i = 0; i < TABLE_STEPS; i++) begin
        power_q[g*TABLE_STEPS+i] <= value;
        value = crc_step(value, 1'b0, poly_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_wait_q <= '0;
    end else if (cand_start_i) begin
      table_wait_q <= TABLE_WAIT_W'(TABLE_GROUPS + 1);
    end else if (table_wait_q != '0) begin
      table_wait_q <= table_wait_q - 1'b1;
    end
  end

  assign table_ready = table_wait_q == '0;

  // ==========================================================================
  // Identifier mask of the symbol
  // ==========================================================================

  // remaining_q holds K - 1 - (information bits seen), so information bit a
  // is a CRC bit carrying identifier bit K - 1 - a when that index is below
  // both the CRC length and the identifier width. A node step carries no
  // CRC bit, but its survivors still move the registers to their new
  // positions.
  logic [   MMAX-1:0] info_bits;
  logic [   MMAX-1:0] id_flip;
  rem_t               remaining_q;
  rem_t               remaining_d;
  logic               info_symbol;
  logic               node_run;
  logic [CHUNK_W-1:0] chunk_bits;

  assign info_symbol = surv_valid_i && !surv_info_i.all_frozen;

  always_comb begin
    rem_t id_index;
    remaining_d = remaining_q;
    for (int j = 0; j < MMAX; j++) begin
      info_bits[j] = !surv_info_i.frozen[j] && (j < (1 << cfg_i.m_log2)) && !surv_info_i.node;
      id_index = remaining_d;
      id_flip[j]   = info_bits[j] && id_index >= 0 && id_index < rem_t'(crc_len_q)
                     && id_index < rem_t'(ID_W) && cfg_i.id[id_index[ID_INDEX_W-1:0]];
      if (info_bits[j]) remaining_d = remaining_d - rem_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
    end else if (cand_start_i) begin
      remaining_q <= rem_t'(cfg_i.k) - rem_t'(1);
    end else if (node_run) begin
      remaining_q <= remaining_q - rem_t'(chunk_bits);
    end else if (info_symbol) begin
      remaining_q <= remaining_d;
    end
  end

  // ==========================================================================
  // Node information bits
  // ==========================================================================

  // A node's information bits are taken in chunks of 16 u bits, chunk k from
  // element 16k, one chunk per cycle into a data register, and the update
  // runs from that register in the next cycle. An SPC node skips its first
  // element and a REP node has its decision in bit 0 alone. The staging
  // register is released with the last chunk.
  localparam int unsigned CHUNKS = LANES / CHUNK;
  localparam int unsigned CHUNK_IDX_W = $clog2(CHUNKS);

  logic                              node_taken_q;
  logic [CHUNK_IDX_W-1:0]            chunk_q;
  logic [  CHUNK_IDX_W:0]            node_chunks;
  logic [    LOG2_NMAX:0]            node_span;
  logic [    LOG2_NMAX:0]            chunk_span;
  logic                              chunk_skip;
  logic                              chunk_last;
  logic [      CHUNK-1:0]            chunk_flip;
  logic [       LMAX-1:0][CHUNK-1:0] chunk_data;

  logic                              node_update_q;
  logic [    CHUNK_W-1:0]            node_bits_q;
  logic [       LMAX-1:0][CHUNK-1:0] node_data_q;

  assign node_run = stage_valid_i && !node_taken_q && table_ready && !cand_start_i;

  always_comb begin
    node_span = '0;
    case (stage_i.kind)
      NODE_RATE1, NODE_SPC: node_span = (LOG2_NMAX + 1)'(1) << stage_i.size_log2;
      NODE_REP:             node_span = (LOG2_NMAX + 1)'(1);
      default:              node_span = '0;
    endcase
    node_chunks = (CHUNK_IDX_W + 1)'((node_span + (LOG2_NMAX + 1)'(CHUNK - 1)) >> $clog2(CHUNK));
    chunk_span  = node_span - ((LOG2_NMAX + 1)'(chunk_q) << $clog2(CHUNK));
    if (chunk_span > (LOG2_NMAX + 1)'(CHUNK)) chunk_span = (LOG2_NMAX + 1)'(CHUNK);
    chunk_skip = stage_i.kind == NODE_SPC && chunk_q == '0;
    chunk_bits = CHUNK_W'(chunk_span) - CHUNK_W'(chunk_skip);
    chunk_last = (CHUNK_IDX_W + 1)'(chunk_q) + 1'b1 >= node_chunks;
  end

  // Identifier bits of the chunk, bit i for its i-th information bit
  always_comb begin
    for (int i = 0; i < CHUNK; i++) begin
      rem_t id_index;
      id_index = remaining_q - rem_t'(i);
      chunk_flip[i] = CHUNK_W'(i) < chunk_bits && id_index >= 0 && id_index < rem_t'(crc_len_q)
                      && id_index < rem_t'(ID_W) && cfg_i.id[id_index[ID_INDEX_W-1:0]];
    end
  end

  // The first information bit goes to the top bit of the chunk, where it
  // meets bit 31 of the register
  always_comb begin
    for (int p = 0; p < LMAX; p++) begin
      logic [CHUNK-1:0] bits;
      bits = stage_i.u[p][chunk_q*CHUNK+:CHUNK];
      if (chunk_skip) bits = bits >> 1;
      for (int i = 0; i < CHUNK; i++) begin
        chunk_data[p][CHUNK-1-i] = CHUNK_W'(i) < chunk_bits && (bits[i] ^ chunk_flip[i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_taken_q  <= 1'b0;
      chunk_q       <= '0;
      node_update_q <= 1'b0;
    end else begin
      node_update_q <= node_run && node_chunks != '0;
      if (cand_start_i || !stage_valid_i) begin
        node_taken_q <= 1'b0;
        chunk_q      <= '0;
      end else if (node_run) begin
        node_taken_q <= chunk_last;
        chunk_q      <= chunk_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (node_run) begin
      node_bits_q <= chunk_bits;
      node_data_q <= chunk_data;
    end
  end

  assign stage_crc_taken_o = node_run && chunk_last;

  // ==========================================================================
  // Survivor register
  // ==========================================================================

  logic                        update_q;
  logic                        last_q;
  logic [MMAX-1:0]             info_bits_q;
  logic [MMAX-1:0]             id_flip_q;
  logic [LMAX-1:0][SLOT_W-1:0] source_q;
  logic [LMAX-1:0][ HYP_W-1:0] hyp_q;
  logic [LMAX-1:0]             active_q;
  pm_t  [LMAX-1:0]             pm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q <= 1'b0;
      last_q   <= 1'b0;
    end else begin
      update_q <= info_symbol && !cand_start_i;
      last_q   <= (surv_valid_i && surv_info_i.last && !surv_info_i.node && !cand_start_i)
                  || (node_run && chunk_last && stage_i.last);
    end
  end

  always_ff @(posedge clk_i) begin
    if (surv_valid_i) begin
      info_bits_q <= info_bits;
      id_flip_q   <= id_flip;
      pm_q        <= pm_i;
      for (int i = 0; i < LMAX; i++) begin
        source_q[i] <= surv_i[i].source;
        hyp_q[i]    <= surv_i[i].hyp;
        active_q[i] <= surv_i[i].active;
      end
    end
  end

  // ==========================================================================
  // CRC registers, by list position
  // ==========================================================================

  crc_t [LMAX-1:0] crc_q;
  crc_t [LMAX-1:0] crc_d;
  crc_t [LMAX-1:0] crc_node;
  crc_t [LMAX-1:0] crc_next;

  always_comb begin
    for (int i = 0; i < LMAX; i++) begin
      crc_d[i] = crc_q[source_q[i]];
      for (int j = 0; j < MMAX; j++) begin
        if (info_bits_q[j]) crc_d[i] = crc_step(crc_d[i], hyp_q[i][j] ^ id_flip_q[j], poly_q);
      end
    end
  end

  // Node chunk of n bits: with the data added at the top, n steps shift the
  // register by n and add power_q[n-1-q] for every set bit 31 - q. The
  // weights are the reversed table moved down by 16 - n entries, so one
  // shifter serves every n.
  localparam int unsigned WEIGHT_SHIFT_W = $clog2(CHUNK * CRC_W);

  crc_t [         CHUNK-1:0] power_reversed;
  crc_t [         CHUNK-1:0] weight;
  logic [WEIGHT_SHIFT_W-1:0] weight_shift;

  always_comb begin
    for (int k = 0; k < CHUNK; k++) power_reversed[k] = power_q[CHUNK-1-k];
    weight_shift = WEIGHT_SHIFT_W'(CHUNK_W'(CHUNK) - node_bits_q) << $clog2(CRC_W);
    weight       = power_reversed >> weight_shift;
    for (int i = 0; i < LMAX; i++) begin
      crc_t seed;
      seed        = crc_q[i] ^ {node_data_q[i], (CRC_W - CHUNK)'(0)};
      crc_node[i] = seed << node_bits_q;
      for (int q = 0; q < CHUNK; q++) begin
        if (seed[CRC_W-1-q]) crc_node[i] = crc_node[i] ^ weight[q];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < LMAX; i++) begin
      if (update_q) crc_next[i] = crc_d[i];
      else if (node_update_q) crc_next[i] = crc_node[i];
      else crc_next[i] = crc_q[i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_start_i) begin
      for (int i = 0; i < LMAX; i++) crc_q[i] <= init_aligned;
    end else begin
      crc_q <= crc_next;
    end
  end

  // ==========================================================================
  // Final selection
  // ==========================================================================

  // Cycle one compares the path metrics of every pair, cycle two combines the
  // comparisons with the pass and active flags into a one-hot winner.
  logic                      rank_valid_q;
  logic [LMAX-1:0]           pass_q;
  logic [LMAX-1:0]           rank_active_q;
  logic [LMAX-1:0][LMAX-1:0] pm_less_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_valid_q <= 1'b0;
    end else begin
      rank_valid_q <= last_q && !cand_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (last_q) begin
      rank_active_q <= active_q;
      for (int i = 0; i < LMAX; i++) begin
        pass_q[i] <= (crc_next[i] == '0);
        for (int j = 0; j < LMAX; j++) pm_less_q[i][j] <= (pm_q[i] < pm_q[j]);
      end
    end
  end

  logic [  LMAX-1:0] winner;
  logic [SLOT_W-1:0] winner_position;
  logic              winner_pass;

  always_comb begin
    logic beats;
    winner_position = '0;
    winner_pass     = 1'b0;
    for (int i = 0; i < LMAX; i++) begin
      winner[i] = rank_active_q[i];
      for (int j = 0; j < LMAX; j++) begin
        beats = 1'b1;
        if (j != i) begin
          if (!rank_active_q[j]) beats = 1'b1;
          else if (pass_q[i] != pass_q[j]) beats = pass_q[i];
          else if (j > i) beats = !pm_less_q[j][i];
          else beats = pm_less_q[i][j];
          winner[i] = winner[i] && beats;
        end
      end
      if (winner[i]) begin
        winner_position = SLOT_W'(i);
        winner_pass     = pass_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_o <= 1'b0;
      sel_pass_o  <= 1'b0;
    end else begin
      sel_valid_o <= rank_valid_q && !cand_start_i;
      if (rank_valid_q) sel_pass_o <= winner_pass;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rank_valid_q) sel_position_o <= winner_position;
  end

  // ==========================================================================
  // Early termination
  // ==========================================================================

  logic et_done_q;
  logic et_hit;

  assign et_hit = surv_valid_i && (!surv_info_i.node || surv_info_i.node_end) && !cand_start_i
                  && !et_done_q && cfg_i.et_threshold != '0 && offset_i > cfg_i.et_threshold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      et_done_q    <= 1'b0;
      early_term_o <= 1'b0;
    end else begin
      early_term_o <= et_hit;
      if (cand_start_i) et_done_q <= 1'b0;
      else if (et_hit) et_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (et_hit) early_term_offset_o <= offset_i;
  end

  logic unused_inputs;

  assign unused_inputs = ^{cfg_i.n_log2, cfg_i.l_log2, cfg_i.q, cfg_i.table_half, cfg_i.tag,
                           cfg_i.index, cfg_i.comb_updated, cfg_i.fast, surv_info_i.symbol,
                           stage_i.level, stage_i.base, stage_i.active, stage_i.origin,
                           stage_i.x};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ASSERT(a_crc_len_range, cand_start_i |-> 32'(cfg_i.crc_len) <= CRC_W)
  `CFY_ASSERT(
      a_poly_current,
      cand_start_i ##1 !cand_start_i |-> poly_q == poly_aligned && crc_len_q == cfg_i.crc_len)
  `CFY_ASSERT(a_one_winner, rank_valid_q |-> $onehot(winner))
  `CFY_ASSERT(a_winner_active, rank_valid_q |-> rank_active_q[0])
  `CFY_ASSERT(a_one_early_term, early_term_o |-> !et_hit)
  `CFY_ASSERT_NEVER(a_node_beside_symbol, update_q && node_update_q)
  `CFY_ASSERT(a_no_survivors_beside_node, surv_valid_i |-> !(stage_valid_i && !node_taken_q))
  `CFY_ASSERT(a_table_ready_at_node, stage_valid_i && !cand_start_i |-> table_ready)
  `CFY_ASSERT(a_node_taken_once, stage_crc_taken_o |=> !node_run)
  `CFY_ASSERT(
      a_node_chunks_fit,
      stage_valid_i && !cand_start_i && (stage_i.kind == NODE_RATE1 || stage_i.kind == NODE_SPC) |-> (32'(1) << stage_i.size_log2) <= LANES)
  `CFY_ASSERT(a_node_bits_counted, node_run |-> remaining_q >= rem_t'(chunk_bits) - rem_t'(1))
  `CFY_ASSERT_KNOWN(a_ctrl_known, {cand_start_i, surv_valid_i, sel_valid_o, early_term_o})

endmodule
