// ============================================================================
// cfy_jobq_tab.sv : candidate checks, table cache and tokens
// ============================================================================

`include "cfy_assert.svh"

module cfy_jobq_tab
  import cfy_pkg::*;
#(
    parameter  int unsigned JOBS        = 8,
    parameter  int unsigned MAP_ENTRIES = 4,
    parameter  int unsigned FRZ_ENTRIES = 8,
    localparam int unsigned PLACE_W     = $clog2(JOBS),
    localparam int unsigned MAP_W       = $clog2(MAP_ENTRIES),
    localparam int unsigned FRZ_W       = $clog2(FRZ_ENTRIES)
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
    input  logic                         ent_ahead_i,
    input  logic        [   PLACE_W-1:0] ent_place_i,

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
    output logic                  res_push_self_o,
    output logic [     TAG_W-1:0] res_push_tag_o,
    output logic [RING_IDX_W-1:0] res_push_slot_o,
    output logic [CAND_IDX_W-1:0] res_push_index_o,

    // frozen-set table
    output logic                          ftab_wr_valid_o,
    output logic                          ftab_wr_half_o,
    output logic         [FTAB_ROW_W-1:0] ftab_wr_addr_o,
    output logic         [AXI_DATA_W-1:0] ftab_wr_data_o,
    output logic                          table_valid_o,
    input  logic                          table_ready_i,
    output table_token_t                  table_o,
    input  logic                          table_release_i,
    input  logic                          table_release_half_i,

    // the job in this place has issued its last token, or was dropped whole
    output logic               tok_done_o,
    output logic [PLACE_W-1:0] tok_place_o,

    output logic busy_o
);

  // Lookup stage states
  typedef enum logic [2:0] {
    A_IDLE,
    A_CHECK,
    A_MAP_REQ,
    A_FRZ_REQ,
    A_HAND
  } lookup_e;

  typedef enum logic [0:0] {
    B_WAIT,
    B_OUT
  } eval_e;

  typedef enum logic [1:0] {
    L_IDLE,
    L_WAIT,
    L_COPY,
    L_TOKEN
  } load_e;

  typedef struct packed {
    cand_entry_t           entry;
    logic [3:0]            high;
    logic [CAND_IDX_W-1:0] index;
    logic                  first;
    logic                  last;
    logic                  list_error;
    logic [RING_IDX_W-1:0] slot;
    logic [TAG_W-1:0]      tag;
    job_cfg_t              job;
    logic                  ahead;
    logic [PLACE_W-1:0]    place;
  } cand_info_t;

  localparam int unsigned MAP_BEATS = MAP_BYTES / BEAT_BYTES;
  localparam int unsigned ROW_W = FRZ_W + FTAB_ROW_W;
  localparam int unsigned N_W = LOG2_NMAX + 1;

  function automatic logic [3:0] frozen_beats(logic [N_LOG2_W-1:0] n_log2);
    return (n_log2 > 4'd7) ? 4'(1 << (n_log2 - 4'd7)) : 4'd1;
  endfunction

  // ==========================================================================
  // Lookup stage
  // ==========================================================================

  lookup_e                  a_state_q;
  cand_info_t               a_q;
  cand_status_e             a_status_q;
  logic         [MAP_W-1:0] a_map_sel_q;
  logic         [FRZ_W-1:0] a_frz_sel_q;
  logic                     a_map_miss_q;
  logic                     a_frz_miss_q;

  logic                     a_take;
  logic                     a_hand;
  logic                     a_frz_done;
  logic                     b_free;

  // A new entry is taken in the cycle the previous one is handed on.
  assign ent_ready_o = a_state_q == A_IDLE || a_hand;
  assign a_take      = ent_valid_i && ent_ready_o;

  // entry checks
  logic [N_W-1:0] n_size;
  logic           n_ok;
  logic           entry_ok;
  logic           comb_used;

  assign n_ok = a_q.entry.n_log2 >= 4'(LOG2_NMIN) && a_q.entry.n_log2 <= 4'(LOG2_NMAX);
  assign n_size = n_ok ? N_W'(1) << a_q.entry.n_log2 : '0;
  assign comb_used = a_q.entry.comb_read || a_q.entry.comb_write;
  assign entry_ok  = n_ok &&
                     a_q.entry.k >= K_W'(a_q.job.crc_len) + 1'b1 && a_q.entry.k <= K_W'(n_size) &&
                     a_q.entry.e != '0 && a_q.entry.e <= E_W'(EMAX) &&
                     a_q.entry.mode inside {RR_REPEAT, RR_PUNCTURE, RR_SHORTEN} &&
                     !(a_q.entry.mode == RR_REPEAT && a_q.entry.e < E_W'(n_size)) &&
                     !(a_q.entry.mode != RR_REPEAT && a_q.entry.e > E_W'(n_size)) &&
                     !a_q.high[0] && a_q.entry.frozen_addr[3:0] == '0 &&
                     !a_q.high[1] && a_q.entry.map_addr[3:0] == '0 &&
                     !(comb_used && (a_q.high[2] || a_q.entry.comb_addr[3:0] != '0)) &&
                     !a_q.high[3] && a_q.entry.result_addr[3:0] == '0;

  // ==========================================================================
  // Table cache
  // ==========================================================================

  // Evaluate, wait and load stage pins. The wait stage holds two
  // candidates, so the map cache has at most three entries pinned and the
  // frozen-set cache five.
  localparam int unsigned WAITS = 2;

  logic                              b_valid_q;
  logic [      MAP_W-1:0]            b_map_sel_q;
  logic [      FRZ_W-1:0]            b_frz_sel_q;
  logic [      WAITS-1:0]            w_valid_q;
  logic [      WAITS-1:0][MAP_W-1:0] w_map_sel_q;
  logic [      WAITS-1:0][FRZ_W-1:0] w_frz_sel_q;
  logic                              pin_valid;
  logic [      FRZ_W-1:0]            pin_idx;
  logic                              pend_pin_valid;
  logic [      FRZ_W-1:0]            pend_pin_idx;
  logic [MAP_ENTRIES-1:0]            map_pinned;
  logic [FRZ_ENTRIES-1:0]            frz_pinned;

  `CFY_ELAB_ASSERT(g_entries_chk, MAP_ENTRIES > WAITS + 1 && FRZ_ENTRIES > WAITS + 3,
                   "cfy_jobq_tab: every table cache needs a free entry past its pins")

  always_comb begin
    map_pinned = '0;
    frz_pinned = '0;
    if (b_valid_q) begin
      map_pinned[b_map_sel_q] = 1'b1;
      frz_pinned[b_frz_sel_q] = 1'b1;
    end
    for (int w = 0; w < WAITS; w++) begin
      if (w_valid_q[w]) begin
        map_pinned[w_map_sel_q[w]] = 1'b1;
        frz_pinned[w_frz_sel_q[w]] = 1'b1;
      end
    end
    if (pin_valid) frz_pinned[pin_idx] = 1'b1;
    if (pend_pin_valid) frz_pinned[pend_pin_idx] = 1'b1;
  end

  logic                           lk_map_hit;
  logic          [     MAP_W-1:0] lk_map_idx;
  logic                           lk_frz_hit;
  logic          [     FRZ_W-1:0] lk_frz_idx;
  logic                           rd_req_take;
  logic                           track_ready;
  logic                           q_ready;
  logic                           q_error;
  logic                           q_perm;
  logic          [       N_W-1:0] q_ones;
  subblock_map_t                  q_map;
  logic                           stage_re;
  logic          [     ROW_W-1:0] stage_raddr;
  logic          [AXI_DATA_W-1:0] stage_rdata;
  logic                           a_first_take;

  assign a_first_take = a_take && ent_first_i;

  cfy_jobq_tcache #(
      .MAP_ENTRIES(MAP_ENTRIES),
      .FRZ_ENTRIES(FRZ_ENTRIES)
  ) u_cache (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lk_clear_i   (a_first_take),
      .lk_map_addr_i(a_q.entry.map_addr),
      .lk_frz_addr_i(a_q.entry.frozen_addr),
      .lk_n_log2_i  (a_q.entry.n_log2),
      .lk_tag_i     (a_q.tag),
      .lk_map_hit_o (lk_map_hit),
      .lk_map_idx_o (lk_map_idx),
      .lk_frz_hit_o (lk_frz_hit),
      .lk_frz_idx_o (lk_frz_idx),
      .map_pinned_i (map_pinned),
      .frz_pinned_i (frz_pinned),
      .req_take_i   (rd_req_take),
      .req_frozen_i (a_state_q == A_FRZ_REQ),
      .req_map_idx_i(a_map_sel_q),
      .req_frz_idx_i(a_frz_sel_q),
      .req_addr_i   (rd_req_addr_o),
      .req_n_log2_i (a_q.entry.n_log2),
      .req_tag_i    (a_q.tag),
      .req_ready_o  (track_ready),
      .rd_valid_i   (rd_valid_i),
      .rd_ready_o   (rd_ready_o),
      .rd_data_i    (rd_data_i),
      .rd_last_i    (rd_last_i),
      .rd_error_i   (rd_error_i),
      .q_map_idx_i  (b_map_sel_q),
      .q_frz_idx_i  (b_frz_sel_q),
      .q_ready_o    (q_ready),
      .q_error_o    (q_error),
      .q_perm_o     (q_perm),
      .q_ones_o     (q_ones),
      .q_map_o      (q_map),
      .stage_re_i   (stage_re),
      .stage_raddr_i(stage_raddr),
      .stage_rdata_o(stage_rdata)
  );

  // ==========================================================================
  // Lookup sequencing
  // ==========================================================================

  logic aborted_lookup;

  assign aborted_lookup = aborted_i[a_q.slot];
  assign a_frz_done     = a_state_q == A_FRZ_REQ && (!a_frz_miss_q || rd_req_take);
  assign a_hand         = (a_state_q == A_HAND || a_frz_done) && (!w_valid_q[WAITS-1] || b_free);
  assign rd_req_take    = rd_req_valid_o && rd_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_state_q    <= A_IDLE;
      a_status_q   <= CST_CRC_PASS;
      a_map_sel_q  <= '0;
      a_frz_sel_q  <= '0;
      a_map_miss_q <= 1'b0;
      a_frz_miss_q <= 1'b0;
    end else begin
      case (a_state_q)
        A_IDLE: begin
          if (a_take) a_state_q <= A_CHECK;
        end
        A_CHECK: begin
          a_map_miss_q <= !lk_map_hit;
          a_frz_miss_q <= !lk_frz_hit;
          a_map_sel_q  <= lk_map_idx;
          a_frz_sel_q  <= lk_frz_idx;
          if (a_q.list_error) begin
            a_status_q <= CST_BUS_ERROR;
            a_state_q  <= A_HAND;
          end else if (aborted_lookup) begin
            a_status_q <= CST_ABORTED;
            a_state_q  <= A_HAND;
          end else if (!entry_ok) begin
            a_status_q <= CST_MALFORMED;
            a_state_q  <= A_HAND;
          end else begin
            a_status_q <= CST_CRC_PASS;
            a_state_q  <= lk_map_hit ? A_FRZ_REQ : A_MAP_REQ;
          end
        end
        A_MAP_REQ: begin
          if (rd_req_take) a_state_q <= A_FRZ_REQ;
        end
        // The candidate is handed on with its last request where it can be.
        A_FRZ_REQ: begin
          if (a_take) a_state_q <= A_CHECK;
          else if (a_hand) a_state_q <= A_IDLE;
          else if (a_frz_done) a_state_q <= A_HAND;
        end
        A_HAND: begin
          if (a_take) a_state_q <= A_CHECK;
          else if (a_hand) a_state_q <= A_IDLE;
        end
        default: a_state_q <= A_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_take) begin
      a_q.entry      <= ent_i;
      a_q.high       <= ent_high_i;
      a_q.index      <= ent_index_i;
      a_q.first      <= ent_first_i;
      a_q.last       <= ent_last_i;
      a_q.list_error <= ent_list_error_i;
      a_q.slot       <= ent_slot_i;
      a_q.tag        <= ent_tag_i;
      a_q.job        <= ent_job_i;
      a_q.ahead      <= ent_ahead_i;
      a_q.place      <= ent_place_i;
    end
  end

  // Table read requests
  always_comb begin
    rd_req_valid_o = 1'b0;
    rd_req_addr_o  = '0;
    rd_req_beats_o = '0;
    if (a_state_q == A_MAP_REQ && a_map_miss_q) begin
      rd_req_valid_o = track_ready;
      rd_req_addr_o  = a_q.entry.map_addr;
      rd_req_beats_o = 9'(MAP_BEATS);
    end else if (a_state_q == A_FRZ_REQ && a_frz_miss_q) begin
      rd_req_valid_o = track_ready;
      rd_req_addr_o  = a_q.entry.frozen_addr;
      rd_req_beats_o = 9'(frozen_beats(a_q.entry.n_log2));
    end
  end

  // ==========================================================================
  // Evaluate stage
  // ==========================================================================

  // Candidates whose reads are out wait in two registers while the one ahead
  // is evaluated, so the tables of four candidates are in flight.
  eval_e                    b_state_q;
  cand_info_t               b_q;
  cand_status_e             status_q;
  cand_info_t   [WAITS-1:0] w_q;
  cand_status_e [WAITS-1:0] w_status_q;
  logic                     b_from_w;
  logic                     b_from_a;
  logic                     w_push;
  logic         [WAITS-1:0] w_load;
  logic         [WAITS-1:0] w_shift;
  logic         [WAITS-1:0] w_keep;
  logic                     out_ready;
  logic                     out_take;
  logic                     aborted_now;
  logic         [  N_W-1:0] b_n_size;

  assign aborted_now = aborted_i[b_q.slot];
  assign out_take    = b_valid_q && b_state_q == B_OUT && out_ready;
  assign b_n_size    = N_W'(1) << b_q.entry.n_log2;
  assign b_free      = !b_valid_q || out_take;
  assign b_from_w    = b_free && w_valid_q[0];
  assign b_from_a    = b_free && !w_valid_q[0] && a_hand;
  assign w_push      = a_hand && !b_from_a;

  // The wait registers move up when the evaluate stage takes the first one,
  // and a handed candidate goes into the first register left free.
  always_comb begin
    w_keep = b_from_w ? (w_valid_q >> 1) : w_valid_q;
    for (int w = 0; w < WAITS; w++) begin
      w_shift[w] = b_from_w && w < WAITS - 1;
      w_load[w]  = w_push && !w_keep[w] && (w == 0 || w_keep[(w+WAITS-1)%WAITS]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q   <= 1'b0;
      b_state_q   <= B_WAIT;
      status_q    <= CST_CRC_PASS;
      b_map_sel_q <= '0;
      b_frz_sel_q <= '0;
      w_valid_q   <= '0;
      w_status_q  <= '{default: CST_CRC_PASS};
      w_map_sel_q <= '0;
      w_frz_sel_q <= '0;
    end else begin
      if (out_take) b_valid_q <= 1'b0;
      if (b_from_w) begin
        b_valid_q   <= 1'b1;
        b_state_q   <= (w_status_q[0] == CST_CRC_PASS) ? B_WAIT : B_OUT;
        status_q    <= w_status_q[0];
        b_map_sel_q <= w_map_sel_q[0];
        b_frz_sel_q <= w_frz_sel_q[0];
      end else if (b_from_a) begin
        b_valid_q   <= 1'b1;
        b_state_q   <= (a_status_q == CST_CRC_PASS) ? B_WAIT : B_OUT;
        status_q    <= a_status_q;
        b_map_sel_q <= a_map_sel_q;
        b_frz_sel_q <= a_frz_sel_q;
      end else if (b_valid_q) begin
        case (b_state_q)
          // The tables are checked in the cycle both are ready.
          B_WAIT: begin
            if (q_ready) begin
              if (q_error) begin
                status_q <= CST_BUS_ERROR;
              end else if (!q_perm || b_n_size - q_ones != N_W'(b_q.entry.k)) begin
                status_q <= CST_MALFORMED;
              end
              b_state_q <= B_OUT;
            end
          end
          default: ;
        endcase
      end

      w_valid_q <= w_keep | w_load;
      for (int w = 0; w < WAITS; w++) begin
        if (w_shift[w]) begin
          w_status_q[w]  <= w_status_q[(w+1)%WAITS];
          w_map_sel_q[w] <= w_map_sel_q[(w+1)%WAITS];
          w_frz_sel_q[w] <= w_frz_sel_q[(w+1)%WAITS];
        end
        if (w_load[w]) begin
          w_status_q[w]  <= a_status_q;
          w_map_sel_q[w] <= a_map_sel_q;
          w_frz_sel_q[w] <= a_frz_sel_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_from_w) b_q <= w_q[0];
    else if (b_from_a) b_q <= a_q;
    for (int w = 0; w < WAITS; w++) begin
      if (w_shift[w]) w_q[w] <= w_q[(w+1)%WAITS];
      if (w_load[w]) w_q[w] <= a_q;
    end
  end

  // ==========================================================================
  // Tokens
  // ==========================================================================

  logic         cand_valid_q;
  cand_token_t  cand_q;
  load_e        load_q;
  cand_status_e out_status;

  assign out_status = aborted_now ? CST_ABORTED : status_q;
  logic load_free;
  logic load_accept;
  logic pend_valid_q;
  logic table_valid_q;
  logic out_drop;
  logic out_issue;
  logic drop_q;
  logic tok_done_q;
  logic [PLACE_W-1:0] tok_place_q;
  logic [RING_IDX_W-1:0] drop_slot_q;

  // A job fetched ahead that is aborted before its first token leaves issues
  // no token and no table. Its candidates still pass to the result unit,
  // which writes their aborted records itself.
  assign out_drop = drop_q || (b_q.first && b_q.ahead && aborted_now);
  assign out_issue = out_take && !out_drop;

  // The next candidate enters the load stage in the cycle its table token
  // leaves.
  // A candidate whose frozen-set load cannot start yet waits in the pending
  // register, so that its token does not wait for the table half that the
  // load ahead of it needs.
  assign load_accept = load_q == L_IDLE || (load_q == L_TOKEN && (!table_valid_q || table_ready_i));
  assign load_free = !pend_valid_q || load_accept;
  assign out_ready = (!cand_valid_q || cand_ready_i) && load_free && res_push_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
    end else begin
      if (cand_valid_q && cand_ready_i) cand_valid_q <= 1'b0;
      if (out_issue) cand_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q      <= 1'b0;
      tok_done_q  <= 1'b0;
      tok_place_q <= '0;
      drop_slot_q <= '0;
    end else begin
      tok_done_q <= out_take && b_q.last;
      if (out_take) begin
        drop_q      <= out_drop && !b_q.last;
        drop_slot_q <= b_q.slot;
        tok_place_q <= b_q.place;
      end
    end
  end

  assign tok_done_o  = tok_done_q;
  assign tok_place_o = tok_place_q;

  always_ff @(posedge clk_i) begin
    if (out_issue) begin
      cand_q.tag        <= b_q.tag;
      cand_q.index      <= b_q.index;
      cand_q.first      <= b_q.first;
      cand_q.last       <= b_q.last;
      cand_q.status     <= out_status;
      cand_q.job        <= b_q.job;
      cand_q.n_log2     <= b_q.entry.n_log2;
      cand_q.k          <= b_q.entry.k;
      cand_q.e          <= b_q.entry.e;
      cand_q.mode       <= b_q.entry.mode;
      cand_q.llr_shift  <= b_q.entry.llr_shift;
      cand_q.comb_read  <= b_q.entry.comb_read;
      cand_q.comb_write <= b_q.entry.comb_write;
      cand_q.comb_addr  <= b_q.entry.comb_addr;
      cand_q.id         <= b_q.entry.id;
      cand_q.map        <= (out_status == CST_CRC_PASS) ? q_map : '0;
    end
  end

  assign cand_valid_o = cand_valid_q;
  assign cand_o = cand_q;

  // A record is written only where its address passes the checks.
  assign res_push_valid_o = out_take;
  assign res_push_self_o = out_drop;
  assign res_push_tag_o = b_q.tag;
  assign res_push_addr_o = b_q.entry.result_addr;
  assign res_push_write_o = !b_q.list_error && !b_q.high[3] && b_q.entry.result_addr[3:0] == '0;
  assign res_push_list_error_o = b_q.list_error;
  assign res_push_last_o = b_q.last;
  assign res_push_slot_o = b_q.slot;
  assign res_push_index_o = b_q.index;

  // ==========================================================================
  // Frozen-set load
  // ==========================================================================

  logic         [           1:0] half_free_q;
  cand_status_e                  ld_status_q;
  logic         [     FRZ_W-1:0] ld_entry_q;
  logic         [           3:0] ld_beats_q;
  logic         [RING_IDX_W-1:0] ld_slot_q;
  logic         [FTAB_ROW_W-1:0] ld_row_q;
  logic                          ld_half_q;
  logic                          ld_loaded_q;
  logic                          wr_valid_q;
  logic         [FTAB_ROW_W-1:0] wr_addr_q;
  table_token_t                  table_q;
  logic                          half_pick;
  cand_status_e                  pend_status_q;
  logic         [     FRZ_W-1:0] pend_entry_q;
  logic         [           3:0] pend_beats_q;
  logic         [RING_IDX_W-1:0] pend_slot_q;
  logic                          load_start;
  logic                          load_from_pend;

  assign pin_valid      = load_q != L_IDLE && ld_status_q == CST_CRC_PASS;
  assign pin_idx        = ld_entry_q;
  assign pend_pin_valid = pend_valid_q && pend_status_q == CST_CRC_PASS;
  assign pend_pin_idx   = pend_entry_q;
  assign load_from_pend = pend_valid_q && load_accept;
  assign load_start     = load_from_pend || (out_issue && load_accept);
  assign half_pick      = !half_free_q[0];
  assign stage_re       = load_q == L_COPY;
  assign stage_raddr    = {ld_entry_q, ld_row_q};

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
        L_IDLE:  ;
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
          // last table write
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

      if (load_start) begin
        ld_status_q <= load_from_pend ? pend_status_q : out_status;
        ld_entry_q  <= load_from_pend ? pend_entry_q : b_frz_sel_q;
        ld_beats_q  <= load_from_pend ? pend_beats_q : frozen_beats(b_q.entry.n_log2);
        ld_slot_q   <= load_from_pend ? pend_slot_q : b_q.slot;
        ld_row_q    <= '0;
        ld_loaded_q <= 1'b0;
        load_q      <= L_WAIT;
      end
    end
  end

  // Pending load
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q  <= 1'b0;
      pend_status_q <= CST_CRC_PASS;
      pend_entry_q  <= '0;
      pend_beats_q  <= '0;
      pend_slot_q   <= '0;
    end else begin
      if (load_from_pend) pend_valid_q <= 1'b0;
      if (out_issue && !(load_accept && !pend_valid_q)) begin
        pend_valid_q  <= 1'b1;
        pend_status_q <= out_status;
        pend_entry_q  <= b_frz_sel_q;
        pend_beats_q  <= frozen_beats(b_q.entry.n_log2);
        pend_slot_q   <= b_q.slot;
      end
    end
  end

  assign ftab_wr_valid_o = wr_valid_q;
  assign ftab_wr_half_o = ld_half_q;
  assign ftab_wr_addr_o = wr_addr_q;
  assign ftab_wr_data_o = stage_rdata;
  assign table_valid_o = table_valid_q;
  assign table_o = table_q;

  assign busy_o = a_state_q != A_IDLE || b_valid_q || w_valid_q != '0 || load_q != L_IDLE ||
                  pend_valid_q ||
                  cand_valid_q || table_valid_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `CFY_ASSERT_STABLE_HS(a_cand_hs, cand_valid_o, cand_ready_i, cand_o)
  `CFY_ASSERT_STABLE_HS(a_table_hs, table_valid_o, table_ready_i, table_o)
  `CFY_ASSERT_NEVER(a_release_free, table_release_i && half_free_q[table_release_half_i])
  `CFY_ASSERT_NEVER(a_write_free, ftab_wr_valid_o && half_free_q[ftab_wr_half_o])
  `CFY_ASSERT_KNOWN(a_ctrl_known, {a_state_q, b_valid_q, w_valid_q, load_q, cand_valid_o,
                                   table_valid_o, ftab_wr_valid_o})
  `CFY_COVER(c_lookup_beside_wait, rd_req_take && b_valid_q && b_state_q == B_WAIT)
  `CFY_COVER(c_four_in_flight,
             rd_req_take && b_valid_q && b_state_q == B_WAIT && w_valid_q[WAITS-1])
  `CFY_ASSERT_NEVER(a_hand_lost, a_hand && w_valid_q[WAITS-1] && !b_from_w)
  `CFY_ASSERT_NEVER(a_wait_order, w_valid_q[WAITS-1] && !w_valid_q[0])
  `CFY_ASSERT_NEVER(a_drop_token, out_issue && b_q.ahead && b_q.first && aborted_now)
  `CFY_ASSERT_NEVER(a_drop_job, out_take && drop_q && (b_q.first || b_q.slot != drop_slot_q))
  `CFY_COVER(c_drop_job, out_take && out_drop && b_q.last)
  `CFY_COVER(c_load_pending, out_issue && !load_accept)
  // The token register frees in the cycle its token is taken, so a first
  // token can follow the last token of the job ahead without an idle cycle
  // but never while that token is still held.
  `CFY_COVER(c_token_across_jobs,
             out_issue && b_q.first && cand_valid_q && cand_ready_i && cand_q.last)

`ifdef CFY_ASSERT_ON
`ifndef SYNTHESIS
  // No token of a dropped job follows its drop
  logic             dropped_seen_q;
  logic [TAG_W-1:0] dropped_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_seen_q <= 1'b0;
      dropped_tag_q  <= '0;
    end else if (out_take && out_drop) begin
      dropped_seen_q <= 1'b1;
      dropped_tag_q  <= b_q.tag;
    end else if (out_issue && b_q.tag != dropped_tag_q) begin
      dropped_seen_q <= 1'b0;
    end
  end

  `CFY_ASSERT_NEVER(a_no_token_dropped, out_issue && dropped_seen_q && b_q.tag == dropped_tag_q)
`endif
`endif

endmodule
