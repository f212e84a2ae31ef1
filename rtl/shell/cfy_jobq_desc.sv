// ============================================================================
// cfy_jobq_desc.sv : decode descriptor and candidate list fetch
// ============================================================================

`include "cfy_assert.svh"

module cfy_jobq_desc
  import cfy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  ring_cfg_t                      ring_i,
    input  job_defaults_t                  defaults_i,
    output logic          [RING_IDX_W-1:0] fetch_o,
    output logic          [     TAG_W-1:0] seq_o,
    output logic                           busy_o,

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

    // jobs in fetch order
    output logic                         job_valid_o,
    input  logic                         job_ready_i,
    output logic        [RING_IDX_W-1:0] job_slot_o,
    output logic        [     TAG_W-1:0] job_tag_o,
    output job_status_e                  job_status_o
);

  typedef enum logic [2:0] {
    S_IDLE,
    S_DESC,
    S_CHECK,
    S_INFO,
    S_LREQ,
    S_LIST
  } state_e;

  localparam int unsigned FLAG_LIST = 24;
  localparam int unsigned FLAG_CRC = 25;
  localparam int unsigned FLAG_ET = 26;
  localparam int unsigned ENTRY_BEATS = CAND_ENTRY_BYTES / BEAT_BYTES;

  state_e                         state_q;
  logic          [RING_IDX_W-1:0] fetch_q;
  logic          [     TAG_W-1:0] seq_q;
  logic          [RING_IDX_W-1:0] slot_q;
  logic          [     TAG_W-1:0] tag_q;
  job_defaults_t                  def_q;
  logic          [         115:0] desc_q;
  logic          [          39:0] desc_list_q;
  logic                           desc_beat_q;
  logic                           desc_error_q;
  job_status_e                    status_q;
  job_cfg_t                       job_q;
  logic          [CAND_CNT_W-1:0] count_q;
  logic          [AXI_ADDR_W-1:0] list_addr_q;
  logic          [RING_IDX_W-1:0] size_mask;
  logic                           fetch_take;
  logic          [CAND_CNT_W-1:0] req_left_q;
  logic                           list_req_take;

  assign size_mask = RING_IDX_W'((1 << ring_i.size_log2) - 1);
  // The list is read one entry per request, so that the read port's buffer
  // credits come back a few beats at a time and the entries stream.
  assign list_req_take = state_q inside {S_LREQ, S_LIST} && req_left_q != '0 && rd_req_ready_i;
  assign fetch_take = state_q == S_IDLE && ring_i.enable && fetch_q != ring_i.tail &&
                      rd_req_ready_i;

  // ==========================================================================
  // Descriptor fields after defaults
  // ==========================================================================

  logic     [          31:0] word0;
  job_cfg_t                  job;
  logic     [CAND_CNT_W-1:0] count;
  logic     [AXI_ADDR_W-1:0] list_addr;
  logic                      format_ok;
  logic     [           5:0] q_limit;
  logic                      list_ok;

  assign word0     = desc_q[31:0];
  assign count     = word0[6:0];
  assign list_addr = desc_list_q;

  always_comb begin
    job.l_log2       = word0[9:8];
    job.m_log2       = word0[11:10];
    job.q            = word0[16:12];
    job.crc_len      = word0[22:17];
    job.crc_poly     = desc_q[63:32];
    job.crc_init     = desc_q[95:64];
    job.et_threshold = desc_q[115:96];
    if (word0[FLAG_LIST]) begin
      job.l_log2 = def_q.l_log2;
      job.m_log2 = def_q.m_log2;
      job.q      = def_q.q;
    end
    if (word0[FLAG_CRC]) begin
      job.crc_len  = def_q.crc_len;
      job.crc_poly = def_q.crc_poly;
      job.crc_init = def_q.crc_init;
    end
    if (word0[FLAG_ET]) job.et_threshold = def_q.et_threshold;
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

  // ==========================================================================
  // Job sequencing
  // ==========================================================================

  logic                  list_beat;
  logic [           1:0] beat_q;
  logic [CAND_IDX_W-1:0] index_q;
  logic                  ended_q;
  logic                  ent_load;
  logic                  ent_full_q;

  assign list_beat = state_q == S_LIST && rd_valid_i && rd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= S_IDLE;
      fetch_q      <= '0;
      seq_q        <= '0;
      slot_q       <= '0;
      tag_q        <= '0;
      desc_beat_q  <= 1'b0;
      desc_error_q <= 1'b0;
      status_q     <= JST_OK;
      count_q      <= '0;
    end else begin
      case (state_q)
        S_IDLE: begin
          if (fetch_take) begin
            fetch_q      <= (fetch_q + 1'b1) & size_mask;
            seq_q        <= seq_q + 1'b1;
            slot_q       <= fetch_q;
            tag_q        <= seq_q;
            desc_beat_q  <= 1'b0;
            desc_error_q <= 1'b0;
            state_q      <= S_DESC;
          end
        end
        S_DESC: begin
          if (rd_valid_i) begin
            desc_beat_q  <= 1'b1;
            desc_error_q <= desc_error_q || rd_error_i;
            if (rd_last_i) state_q <= S_CHECK;
          end
        end
        S_CHECK: begin
          count_q <= count;
          if (desc_error_q) status_q <= JST_DESC_BUS;
          else if (!format_ok) status_q <= JST_DESC_FORMAT;
          else status_q <= JST_OK;
          state_q <= S_INFO;
        end
        S_INFO: begin
          if (job_ready_i) state_q <= (status_q == JST_OK) ? S_LREQ : S_IDLE;
        end
        S_LREQ: begin
          if (rd_req_ready_i) state_q <= S_LIST;
        end
        S_LIST: begin
          if (list_beat && beat_q == 2'(ENTRY_BEATS - 1) && {1'b0, index_q} == count_q - 1'b1) begin
            state_q <= S_IDLE;
          end
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == S_IDLE && fetch_take) def_q <= defaults_i;
    if (state_q == S_CHECK) begin
      job_q       <= job;
      list_addr_q <= list_addr;
    end else if (list_req_take) begin
      list_addr_q <= list_addr_q + AXI_ADDR_W'(CAND_ENTRY_BYTES);
    end
    if (state_q == S_DESC && rd_valid_i) begin
      if (desc_beat_q) desc_list_q <= rd_data_i[39:0];
      else desc_q <= rd_data_i[115:0];
    end
  end

  // Entries still to request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) req_left_q <= '0;
    else if (state_q == S_CHECK) req_left_q <= count;
    else if (list_req_take) req_left_q <= req_left_q - 1'b1;
  end

  always_comb begin
    rd_req_valid_o = 1'b0;
    rd_req_addr_o  = '0;
    rd_req_beats_o = '0;
    if (state_q == S_IDLE) begin
      rd_req_valid_o = ring_i.enable && fetch_q != ring_i.tail;
      rd_req_addr_o  = ring_i.base + AXI_ADDR_W'({fetch_q, 6'b0});
      rd_req_beats_o = 9'(RING_SLOT_BYTES / BEAT_BYTES / 2);
    end else if (state_q inside {S_LREQ, S_LIST}) begin
      rd_req_valid_o = req_left_q != '0;
      rd_req_addr_o  = list_addr_q;
      rd_req_beats_o = 9'(ENTRY_BEATS);
    end
  end

  assign job_valid_o  = state_q == S_INFO;
  assign job_slot_o   = slot_q;
  assign job_tag_o    = tag_q;
  assign job_status_o = status_q;

  assign fetch_o = fetch_q;
  assign seq_o   = seq_q;
  assign busy_o  = state_q != S_IDLE;

  // ==========================================================================
  // Candidate entries
  // ==========================================================================

  // A beat with an error ends the list at its entry, which is passed on with
  // the error flag and marked last. The remaining beats are drained.
  logic              ent_error_q;
  cand_entry_t       ent_q;
  logic        [3:0] high_q;

  assign ent_load = list_beat && beat_q == 2'(ENTRY_BEATS - 1) && !ended_q;
  assign rd_ready_o = (state_q == S_DESC) ||
                      (state_q == S_LIST && (beat_q != 2'(ENTRY_BEATS - 1) || ended_q ||
                                             !ent_full_q || ent_ready_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q      <= '0;
      index_q     <= '0;
      ended_q     <= 1'b0;
      ent_error_q <= 1'b0;
      ent_full_q  <= 1'b0;
    end else begin
      if (state_q == S_LREQ) begin
        beat_q      <= '0;
        index_q     <= '0;
        ended_q     <= 1'b0;
        ent_error_q <= 1'b0;
      end else if (list_beat) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q == 2'(ENTRY_BEATS - 1)) begin
          index_q     <= index_q + 1'b1;
          ent_error_q <= 1'b0;
          if (ent_error_q || rd_error_i) ended_q <= 1'b1;
        end else begin
          ent_error_q <= ent_error_q || rd_error_i;
        end
      end
      if (ent_load) ent_full_q <= 1'b1;
      else if (ent_ready_i) ent_full_q <= 1'b0;
    end
  end

  // entry fields, bytes 0 to 47
  always_ff @(posedge clk_i) begin
    if (list_beat && !ended_q) begin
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
        2'd2: begin
          ent_q.result_addr <= rd_data_i[39:0];
          high_q[3]         <= |rd_data_i[63:40];
        end
        default: ;
      endcase
    end
  end

  // output register
  logic                  out_error_q;
  logic                  out_last_q;
  logic [CAND_IDX_W-1:0] out_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_error_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_index_q <= '0;
    end else if (ent_load) begin
      out_error_q <= ent_error_q || rd_error_i;
      out_last_q  <= ent_error_q || rd_error_i || ({1'b0, index_q} == count_q - 1'b1);
      out_index_q <= index_q;
    end
  end

  // Job fields are held with the entry, because the next job may be fetched
  // while the last entry still waits.
  cand_entry_t                  ent_hold_q;
  logic        [           3:0] high_hold_q;
  logic        [RING_IDX_W-1:0] slot_hold_q;
  logic        [     TAG_W-1:0] tag_hold_q;
  job_cfg_t                     job_hold_q;

  always_ff @(posedge clk_i) begin
    if (ent_load) begin
      ent_hold_q  <= ent_q;
      high_hold_q <= high_q;
      slot_hold_q <= slot_q;
      tag_hold_q  <= tag_q;
      job_hold_q  <= job_q;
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

  // ==========================================================================
  // Checks
  // ==========================================================================

  `CFY_ASSERT_STABLE_HS(a_ent_hs, ent_valid_o, ent_ready_i, {ent_o, ent_index_o, ent_last_o,
                                                             ent_list_error_o})
  `CFY_ASSERT_STABLE_HS(a_job_hs, job_valid_o, job_ready_i, {job_slot_o, job_tag_o, job_status_o})
  `CFY_ASSERT_NEVER(a_list_overrun, ent_load && {1'b0, index_q} >= count_q)
  `CFY_ASSERT_NEVER(a_beat_idle, rd_valid_i && rd_ready_o && !(state_q inside {S_DESC, S_LIST}))
  `CFY_ASSERT_KNOWN(a_ctrl_known, {state_q, rd_req_valid_o, rd_ready_o, ent_valid_o, job_valid_o})

endmodule
