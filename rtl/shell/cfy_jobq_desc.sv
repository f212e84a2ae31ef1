// ============================================================================
// cfy_jobq_desc.sv : decode descriptor and candidate list fetch
// ============================================================================

`include "cfy_assert.svh"

module cfy_jobq_desc
  import cfy_pkg::*;
#(
    parameter  int unsigned JOBS    = 8,
    localparam int unsigned PLACE_W = $clog2(JOBS)
) (
    input logic clk_i,
    input logic rst_ni,

    input  ring_cfg_t                      ring_i,
    input  job_defaults_t                  defaults_i,
    output logic          [RING_IDX_W-1:0] fetch_o,
    output logic          [     TAG_W-1:0] seq_o,
    output logic                           busy_o,

    // the job in this place has issued its last token
    input logic               tok_done_i,
    input logic [PLACE_W-1:0] tok_place_i,

    // reads with ID 0
    output logic                  rd_req_valid_o,
    input  logic                  rd_req_ready_i,
    output logic [AXI_ADDR_W-1:0] rd_req_addr_o,
    output logic [           8:0] rd_req_beats_o,
    input  logic                  rd_valid_i,
    output logic                  rd_ready_o,
    input  logic [AXI_DATA_W-1:0] rd_data_i,
    input  logic                  rd_last_i,
    input  logic                  rd_error_i,

    // candidate entries in list order
    output logic                         ent_valid_o,
    input  logic                         ent_ready_i,
    output cand_entry_t                  ent_o,
    output logic        [           3:0] ent_high_o,
    output logic        [CAND_IDX_W-1:0] ent_index_o,
    output logic                         ent_first_o,
    output logic                         ent_last_o,
    output logic                         ent_list_error_o,
    output logic        [RING_IDX_W-1:0] ent_slot_o,
    output logic        [     TAG_W-1:0] ent_tag_o,
    output job_cfg_t                     ent_job_o,
    output logic                         ent_ahead_o,
    output logic        [   PLACE_W-1:0] ent_place_o,

    // jobs in fetch order
    output logic                         job_valid_o,
    input  logic                         job_ready_i,
    output logic        [RING_IDX_W-1:0] job_slot_o,
    output logic        [     TAG_W-1:0] job_tag_o,
    output job_status_e                  job_status_o
);

  `CFY_ELAB_ASSERT(g_jobs_chk, JOBS >= 2 && (JOBS & (JOBS - 1)) == 0,
                   "cfy_jobq_desc: JOBS must be a power of two >= 2")

  // Read issued with ID 0, in request order
  typedef struct packed {
    logic                  desc;
    logic                  last;
    logic [CAND_IDX_W-1:0] index;
    logic [PLACE_W-1:0]    place;
  } read_kind_t;

  // Fields of an entry's first two beats, in the order of cand_entry_t, which
  // ends with the result address of the third
  typedef struct packed {
    logic [N_LOG2_W-1:0]   n_log2;
    logic [K_W-1:0]        k;
    logic [E_W-1:0]        e;
    rr_mode_e              mode;
    logic [SHIFT_W-1:0]    llr_shift;
    logic                  comb_read;
    logic                  comb_write;
    logic [ID_W-1:0]       id;
    logic [AXI_ADDR_W-1:0] frozen_addr;
    logic [AXI_ADDR_W-1:0] map_addr;
    logic [AXI_ADDR_W-1:0] comb_addr;
  } entry_head_t;

  `CFY_ELAB_ASSERT(g_entry_chk, $bits(entry_head_t) + AXI_ADDR_W == $bits(cand_entry_t),
                   "cfy_jobq_desc: entry_head_t must be cand_entry_t less its result address")

  // One job from its descriptor read to its last token. The configuration
  // holds the defaults until the descriptor is checked, and the job's own
  // values after that.
  typedef struct packed {
    logic [RING_IDX_W-1:0] slot;
    logic [TAG_W-1:0]      tag;
    logic                  ahead;
    job_cfg_t              cfg;
    logic [CAND_CNT_W-1:0] count;
    logic [AXI_ADDR_W-1:0] list_addr;
    job_status_e           status;
  } place_t;

  localparam int unsigned FLAG_LIST = 24;
  localparam int unsigned FLAG_CRC = 25;
  localparam int unsigned FLAG_ET = 26;
  localparam int unsigned FAST_LSB = 27;
  localparam int unsigned FLAG_FAST = 31;
  // Bytes 48 to 63 of an entry are reserved and are not read.
  localparam int unsigned ENTRY_READ_BYTES = 48;
  localparam int unsigned ENTRY_BEATS = ENTRY_READ_BYTES / BEAT_BYTES;
  localparam int unsigned KIND_DEPTH = 16;

  // ==========================================================================
  // Job places
  // ==========================================================================

  // Places are taken in fetch order at the descriptor read and given back in
  // the same order once their jobs are done with their tokens, so at most
  // JOBS jobs are fetched and not done. Descriptor reads of several jobs are
  // outstanding together, and their data returns in request order.
  place_t                      place_q     [JOBS];
  logic       [      JOBS-1:0] valid_q;
  logic       [      JOBS-1:0] checked_q;
  logic       [      JOBS-1:0] handed_q;
  logic       [      JOBS-1:0] listed_q;
  logic       [      JOBS-1:0] done_q;
  logic       [   PLACE_W-1:0] alloc_q;
  logic       [   PLACE_W-1:0] free_q;
  logic       [   PLACE_W-1:0] info_q;
  logic       [RING_IDX_W-1:0] fetch_q;
  logic       [     TAG_W-1:0] seq_q;
  logic       [RING_IDX_W-1:0] size_mask;
  logic       [      JOBS-1:0] done_set;
  logic       [      JOBS-1:0] pending;
  logic                        fetch_want;
  logic                        fetch_take;
  logic                        desc_sel;
  logic                        desc_hold_q;
  logic                        list_hold_q;
  logic                        info_take;
  logic                        free_take;
  logic                        kind_ready;
  logic                        list_take;
  logic                        list_skip;
  logic                        list_start;
  logic       [   PLACE_W-1:0] list_q;
  logic                        desc_beat;
  logic                        chk_valid_q;
  logic       [   PLACE_W-1:0] chk_place_q;
  read_kind_t                  kind;

  assign size_mask  = RING_IDX_W'((1 << ring_i.size_log2) - 1);
  assign fetch_want = ring_i.enable && fetch_q != ring_i.tail && !valid_q[alloc_q];
  assign desc_sel   = desc_hold_q || (fetch_want && !list_hold_q);
  assign fetch_take = desc_sel && kind_ready && rd_req_ready_i;

  // A job with a descriptor error is done with its tokens when the list
  // stage passes it, so that its place is never given back before the list
  // stage has seen it.
  always_comb begin
    done_set = '0;
    if (tok_done_i) done_set[tok_place_i] = 1'b1;
    if (list_skip) done_set[list_q] = 1'b1;
  end

  assign pending   = valid_q & ~(done_q | done_set);
  assign free_take = valid_q[free_q] && (done_q[free_q] || done_set[free_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      checked_q <= '0;
      handed_q  <= '0;
      listed_q  <= '0;
      done_q    <= '0;
      alloc_q   <= '0;
      free_q    <= '0;
      info_q    <= '0;
      fetch_q   <= '0;
      seq_q     <= '0;
    end else begin
      done_q  <= done_q | done_set;
      fetch_q <= fetch_q & size_mask;
      if (chk_valid_q) checked_q[chk_place_q] <= 1'b1;
      if (info_take) begin
        handed_q[info_q] <= 1'b1;
        info_q           <= info_q + 1'b1;
      end
      if (list_start || list_skip) listed_q[list_q] <= 1'b1;
      if (free_take) begin
        valid_q[free_q]   <= 1'b0;
        checked_q[free_q] <= 1'b0;
        handed_q[free_q]  <= 1'b0;
        listed_q[free_q]  <= 1'b0;
        done_q[free_q]    <= 1'b0;
        free_q            <= free_q + 1'b1;
      end
      if (fetch_take) begin
        valid_q[alloc_q] <= 1'b1;
        alloc_q          <= alloc_q + 1'b1;
        fetch_q          <= (fetch_q + 1'b1) & size_mask;
        seq_q            <= seq_q + 1'b1;
      end
    end
  end

  assign fetch_o = fetch_q & size_mask;
  assign seq_o   = seq_q;

  // ==========================================================================
  // Descriptor check
  // ==========================================================================

  // The two beats of a descriptor are collected, and the job is checked in
  // the cycle after the last one.
  logic                         desc_beat_q;
  logic                         desc_error_q;
  logic        [         115:0] desc_q;
  logic        [          39:0] desc_list_q;
  logic                         chk_error_q;
  job_cfg_t                     def;
  logic        [          31:0] word0;
  job_cfg_t                     job;
  logic        [CAND_CNT_W-1:0] count;
  logic        [AXI_ADDR_W-1:0] list_addr;
  logic                         format_ok;
  logic        [           5:0] q_limit;
  logic                         list_ok;
  job_status_e                  chk_status;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_beat_q  <= 1'b0;
      desc_error_q <= 1'b0;
      chk_valid_q  <= 1'b0;
      chk_error_q  <= 1'b0;
      chk_place_q  <= '0;
    end else begin
      chk_valid_q <= desc_beat && rd_last_i;
      if (desc_beat) begin
        desc_beat_q  <= !rd_last_i;
        desc_error_q <= !rd_last_i && (desc_error_q || rd_error_i);
      end
      if (desc_beat && rd_last_i) begin
        chk_error_q <= desc_error_q || rd_error_i;
        chk_place_q <= kind.place;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_beat) begin
      if (desc_beat_q) desc_list_q <= rd_data_i[39:0];
      else desc_q <= rd_data_i[115:0];
    end
  end

  assign def       = place_q[chk_place_q].cfg;
  assign word0     = desc_q[31:0];
  assign count     = word0[6:0];
  assign list_addr = desc_list_q;

  // Descriptor fields after defaults
  always_comb begin
    job.l_log2       = word0[9:8];
    job.m_log2       = word0[11:10];
    job.q            = word0[16:12];
    job.crc_len      = word0[22:17];
    job.crc_poly     = desc_q[63:32];
    job.crc_init     = desc_q[95:64];
    job.et_threshold = desc_q[115:96];
    job.fast         = word0[FAST_LSB+:4];
    if (word0[FLAG_LIST]) begin
      job.l_log2 = def.l_log2;
      job.m_log2 = def.m_log2;
      job.q      = def.q;
    end
    if (word0[FLAG_CRC]) begin
      job.crc_len  = def.crc_len;
      job.crc_poly = def.crc_poly;
      job.crc_init = def.crc_init;
    end
    if (word0[FLAG_ET]) job.et_threshold = def.et_threshold;
    if (word0[FLAG_FAST]) job.fast = def.fast;
  end

  // Limit of q
  always_comb begin
    case (job.m_log2)
      2'd0:    q_limit = 6'd2;
      2'd1:    q_limit = 6'd4;
      default: q_limit = 6'd16;
    endcase
  end

  // A list size above the configured LMAX is refused
  if (LOG2_LMAX < 3) begin : g_list_limit
    assign list_ok = job.l_log2 <= L_LOG2_W'(LOG2_LMAX);
  end else begin : g_list_any
    assign list_ok = 1'b1;
  end

  assign format_ok = count != '0 && count <= CAND_CNT_W'(CAND_MAX) && job.m_log2 != 2'd3 &&
                     job.q != '0 && 6'(job.q) <= q_limit && job.crc_len <= 6'd32 &&
                     list_ok && list_addr[3:0] == 4'd0;

  always_comb begin
    if (chk_error_q) chk_status = JST_DESC_BUS;
    else if (!format_ok) chk_status = JST_DESC_FORMAT;
    else chk_status = JST_OK;
  end

  // Place contents
  always_ff @(posedge clk_i) begin
    if (fetch_take) begin
      place_q[alloc_q].slot  <= fetch_q;
      place_q[alloc_q].tag   <= seq_q;
      place_q[alloc_q].ahead <= |pending;
      place_q[alloc_q].cfg   <= job_cfg_t'(defaults_i);
    end
    if (chk_valid_q) begin
      place_q[chk_place_q].cfg       <= job;
      place_q[chk_place_q].count     <= count;
      place_q[chk_place_q].list_addr <= list_addr;
      place_q[chk_place_q].status    <= chk_status;
    end
  end

  // ==========================================================================
  // Jobs to the completion unit
  // ==========================================================================

  assign job_valid_o  = valid_q[info_q] && checked_q[info_q] && !handed_q[info_q];
  assign info_take    = job_valid_o && job_ready_i;
  assign job_slot_o   = place_q[info_q].slot;
  assign job_tag_o    = place_q[info_q].tag;
  assign job_status_o = place_q[info_q].status;

  // ==========================================================================
  // List requests
  // ==========================================================================

  // Lists are requested in place order once each job has been handed to the
  // completion unit. The next job's list follows the last list request of
  // the current one in the same cycle.
  logic                  list_active_q;
  logic [   PLACE_W-1:0] list_place_q;
  logic [CAND_CNT_W-1:0] req_left_q;
  logic [CAND_IDX_W-1:0] req_index_q;
  logic [AXI_ADDR_W-1:0] list_addr_q;
  logic                  list_ready;

  assign list_ready = valid_q[list_q] && handed_q[list_q] && !listed_q[list_q];
  assign list_skip = list_ready && place_q[list_q].status != JST_OK;
  assign list_start = list_ready && place_q[list_q].status == JST_OK &&
                      (!list_active_q || (list_take && req_left_q == CAND_CNT_W'(1)));
  assign list_take = list_active_q && !desc_sel && kind_ready && rd_req_ready_i;

  // A request that the read port has not taken is presented again in the
  // next cycle, whatever the ring enable or TAIL do. A descriptor read
  // otherwise goes ahead of the list.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_hold_q <= 1'b0;
      list_hold_q <= 1'b0;
    end else begin
      desc_hold_q <= desc_sel && kind_ready && !rd_req_ready_i;
      list_hold_q <= list_active_q && !desc_sel && kind_ready && !rd_req_ready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q        <= '0;
      list_active_q <= 1'b0;
      list_place_q  <= '0;
      req_left_q    <= '0;
      req_index_q   <= '0;
    end else begin
      if (list_start || list_skip) list_q <= list_q + 1'b1;
      if (list_start) begin
        list_active_q <= 1'b1;
        list_place_q  <= list_q;
        req_left_q    <= place_q[list_q].count;
        req_index_q   <= '0;
      end else if (list_take) begin
        list_active_q <= req_left_q != CAND_CNT_W'(1);
        req_left_q    <= req_left_q - 1'b1;
        req_index_q   <= req_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (list_start) list_addr_q <= place_q[list_q].list_addr;
    else if (list_take) list_addr_q <= list_addr_q + AXI_ADDR_W'(CAND_ENTRY_BYTES);
  end

  // The list is read one entry per request, so that the read port's buffer
  // credits come back a few beats at a time and the entries stream.
  always_comb begin
    rd_req_valid_o = 1'b0;
    rd_req_addr_o  = '0;
    rd_req_beats_o = '0;
    if (desc_sel) begin
      rd_req_valid_o = kind_ready;
      rd_req_addr_o  = ring_i.base + AXI_ADDR_W'({fetch_q, 6'b0});
      rd_req_beats_o = 9'(RING_SLOT_BYTES / BEAT_BYTES / 2);
    end else if (list_active_q) begin
      rd_req_valid_o = kind_ready;
      rd_req_addr_o  = list_addr_q;
      rd_req_beats_o = 9'(ENTRY_BEATS);
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  read_kind_t                            kind_in;
  logic                                  kind_valid;
  logic                                  kind_pop;
  logic       [$clog2(KIND_DEPTH+1)-1:0] kind_count;

  assign kind_in.desc  = desc_sel;
  assign kind_in.last  = req_left_q == CAND_CNT_W'(1);
  assign kind_in.index = req_index_q;
  assign kind_in.place = desc_sel ? alloc_q : list_place_q;

  // Reads of both kinds that the read port can hold
  cfy_fifo #(
      .DEPTH        (KIND_DEPTH),
      .T            (read_kind_t),
      .CHECK_PUSH_HS(1'b0)
  ) u_kind (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(fetch_take || list_take),
      .push_ready_o(kind_ready),
      .push_data_i (kind_in),
      .pop_valid_o (kind_valid),
      .pop_ready_i (kind_pop),
      .pop_data_o  (kind),
      .count_o     (kind_count)
  );

  logic unused_kind_count;
  assign unused_kind_count = ^kind_count;

  // A beat with an error ends the list at its entry, which is passed on with
  // the error flag and marked last. The remaining entries of that job are
  // drained.
  logic              list_beat;
  logic        [1:0] beat_q;
  logic              ended_q;
  logic              ended;
  logic              ent_load;
  logic              ent_full_q;
  logic              ent_error_q;
  logic              entry_end;
  entry_head_t       ent_q;
  logic        [2:0] high_q;

  assign desc_beat = rd_valid_i && kind_valid && kind.desc;
  assign list_beat = rd_valid_i && rd_ready_o && kind_valid && !kind.desc;
  assign entry_end = beat_q == 2'(ENTRY_BEATS - 1);
  assign ended = ended_q && kind.index != '0;
  assign ent_load = list_beat && entry_end && !ended;
  assign kind_pop = rd_valid_i && rd_ready_o && rd_last_i;
  assign rd_ready_o = kind_valid && (kind.desc || !entry_end || ended || !ent_full_q ||
                                     ent_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q      <= '0;
      ended_q     <= 1'b0;
      ent_error_q <= 1'b0;
      ent_full_q  <= 1'b0;
    end else begin
      if (list_beat) begin
        beat_q <= entry_end ? '0 : beat_q + 1'b1;
        if (entry_end) begin
          ent_error_q <= 1'b0;
          ended_q     <= ended || ent_error_q || rd_error_i;
        end else begin
          ent_error_q <= ent_error_q || rd_error_i;
        end
      end
      if (ent_load) ent_full_q <= 1'b1;
      else if (ent_ready_i) ent_full_q <= 1'b0;
    end
  end

  // Entry fields of the first two beats. The third beat goes straight to
  // the output register with them.
  always_ff @(posedge clk_i) begin
    if (list_beat && !ended) begin
      case (beat_q)
        2'd0: begin
          ent_q.n_log2      <= rd_data_i[3:0];
          ent_q.k           <= rd_data_i[18:8];
          ent_q.mode        <= rr_mode_e'(rd_data_i[21:20]);
          ent_q.llr_shift   <= rd_data_i[23:22];
          ent_q.comb_read   <= rd_data_i[24];
          ent_q.comb_write  <= rd_data_i[25];
          ent_q.e           <= rd_data_i[45:32];
          ent_q.id          <= rd_data_i[63:48];
          ent_q.frozen_addr <= rd_data_i[103:64];
          high_q[0]         <= |rd_data_i[127:104];
        end
        2'd1: begin
          ent_q.map_addr  <= rd_data_i[39:0];
          high_q[1]       <= |rd_data_i[63:40];
          ent_q.comb_addr <= rd_data_i[103:64];
          high_q[2]       <= |rd_data_i[127:104];
        end
        default: ;
      endcase
    end
  end

  // Output register, with the fields of the entry's job
  logic                         out_error_q;
  logic                         out_last_q;
  logic        [CAND_IDX_W-1:0] out_index_q;
  cand_entry_t                  ent_hold_q;
  logic        [           3:0] high_hold_q;
  logic        [RING_IDX_W-1:0] slot_hold_q;
  logic        [     TAG_W-1:0] tag_hold_q;
  job_cfg_t                     job_hold_q;
  logic                         ahead_hold_q;
  logic        [   PLACE_W-1:0] place_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_error_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_index_q <= '0;
    end else if (ent_load) begin
      out_error_q <= ent_error_q || rd_error_i;
      out_last_q  <= ent_error_q || rd_error_i || kind.last;
      out_index_q <= kind.index;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ent_load) begin
      ent_hold_q   <= cand_entry_t'({ent_q, rd_data_i[AXI_ADDR_W-1:0]});
      high_hold_q  <= {|rd_data_i[63:40], high_q};
      slot_hold_q  <= place_q[kind.place].slot;
      tag_hold_q   <= place_q[kind.place].tag;
      job_hold_q   <= place_q[kind.place].cfg;
      ahead_hold_q <= place_q[kind.place].ahead;
      place_hold_q <= kind.place;
    end
  end

  assign ent_valid_o      = ent_full_q;
  assign ent_o            = ent_hold_q;
  assign ent_high_o       = high_hold_q;
  assign ent_index_o      = out_index_q;
  assign ent_first_o      = out_index_q == '0;
  assign ent_last_o       = out_last_q;
  assign ent_list_error_o = out_error_q;
  assign ent_slot_o       = slot_hold_q;
  assign ent_tag_o        = tag_hold_q;
  assign ent_job_o        = job_hold_q;
  assign ent_ahead_o      = ahead_hold_q;
  assign ent_place_o      = place_hold_q;

  assign busy_o           = |valid_q || desc_hold_q || list_active_q || kind_valid || ent_full_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  logic [JOBS-1:0] alloc_onehot;
  assign alloc_onehot = JOBS'(1) << alloc_q;

  `CFY_ASSERT_STABLE_HS(a_ent_hs, ent_valid_o, ent_ready_i, {ent_o, ent_index_o, ent_last_o,
                                                             ent_list_error_o, ent_place_o})
  `CFY_ASSERT_STABLE_HS(a_job_hs, job_valid_o, job_ready_i, {job_slot_o, job_tag_o, job_status_o})
  `CFY_ASSERT_NEVER(a_beat_stray, rd_valid_i && !kind_valid)
  `CFY_ASSERT_NEVER(a_desc_beat_place, desc_beat && (!valid_q[kind.place] || checked_q[kind.place]))
  `CFY_ASSERT_NEVER(
      a_tok_done_place,
      tok_done_i && (!valid_q[tok_place_i] || done_q[tok_place_i] || !handed_q[tok_place_i]))
  `CFY_ASSERT_NEVER(a_tok_done_error, tok_done_i && place_q[tok_place_i].status != JST_OK)
  `CFY_ASSERT_NEVER(a_kind_lost, (fetch_take || list_take) && !kind_ready)
  `CFY_ASSERT_STABLE_HS(a_req_hs, rd_req_valid_o, rd_req_ready_i, {desc_sel, rd_req_addr_o,
                                                                   rd_req_beats_o})
  `CFY_ASSERT(a_fetch_range, $stable(ring_i.size_log2) |-> (fetch_q & ~size_mask) == '0)
  `CFY_ASSERT_NEVER(a_desc_outside, fetch_take && (fetch_q & ~size_mask) != '0)
  `CFY_COVER(c_desc_beside_list, desc_beat && list_active_q)
  `CFY_COVER(c_desc_held_off, fetch_take && desc_hold_q && !ring_i.enable)
  `CFY_COVER(c_fetch_ahead, fetch_take && pending != '0)
  `CFY_COVER(c_desc_overlap, fetch_take && (valid_q & ~checked_q) != '0)
  `CFY_COVER(c_places_full, fetch_take && (pending | alloc_onehot) == '1)
  `CFY_COVER(c_error_behind_tokens, list_skip && free_q != list_q)
  `CFY_ASSERT_KNOWN(a_ctrl_known, {valid_q, rd_req_valid_o, rd_ready_o, ent_valid_o, job_valid_o})

endmodule
