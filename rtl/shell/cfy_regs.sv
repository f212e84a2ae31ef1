// ============================================================================
// cfy_regs.sv : APB4 register block and interrupt
// ============================================================================

`include "cfy_assert.svh"

module cfy_regs
  import cfy_pkg::*;
  import cfy_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    // job queue
    output ring_cfg_t                      dec_ring_o,
    output ring_cfg_t                      enc_ring_o,
    input  ring_state_t                    dec_state_i,
    input  ring_state_t                    enc_state_i,
    output job_defaults_t                  defaults_o,
    output logic                           abort_valid_o,
    output logic          [RING_IDX_W-1:0] abort_index_o,
    input  event_t                         events_i,
    input  logic                           dec_busy_i,
    input  logic                           enc_busy_i,

    output logic irq_o
);

  localparam int unsigned CNT_W = 32;
  localparam int unsigned CNT_STEP_W = 2;
  localparam int unsigned COUNTERS = 6;
  localparam int unsigned CNT_DECODED = 0;
  localparam int unsigned CNT_PASS = 1;
  localparam int unsigned CNT_FAIL = 2;
  localparam int unsigned CNT_ET = 3;
  localparam int unsigned CNT_ABORTED = 4;
  localparam int unsigned CNT_ERRORS = 5;

  // ==========================================================================
  // Access decode
  // ==========================================================================

  logic                  access;
  logic                  wr;
  logic                  mapped;
  logic                  size_error;
  logic [APB_DATA_W-1:0] write_mask;

  // An access during the reset synchronizer window is held until the core
  // leaves reset. The APB master is itself in reset before that, so pready
  // reads high whenever no access is pending.
  assign pready_o = rst_ni || !(psel_i && penable_i);
  assign access   = psel_i && penable_i && rst_ni;
  assign wr       = access && pwrite_i && mapped;

  for (genvar b = 0; b < APB_DATA_W / 8; b++) begin : g_write_mask
    assign write_mask[8*b+:8] = {8{pstrb_i[b]}};
  end

  // Byte-merged write value
  logic [APB_DATA_W-1:0] rdata;
  logic [APB_DATA_W-1:0] write_merged;

  assign write_merged = (rdata & ~write_mask) | (pwdata_i & write_mask);

  always_comb begin
    case (paddr_i)
      REG_ID, REG_CTRL, REG_STATUS, REG_ABORT, REG_IRQ_ENABLE, REG_IRQ_STATUS,
      REG_ERR_CAPTURE, REG_DEC_BASE_LO, REG_DEC_BASE_HI, REG_DEC_SIZE, REG_DEC_HEAD,
      REG_DEC_TAIL, REG_DEC_FETCH, REG_DEC_SEQ, REG_ENC_BASE_LO, REG_ENC_BASE_HI,
      REG_ENC_SIZE, REG_ENC_HEAD, REG_ENC_TAIL, REG_ENC_FETCH, REG_ENC_SEQ,
      REG_DEF_LIST, REG_DEF_CRC_POLY, REG_DEF_CRC_INIT, REG_DEF_CRC_LEN, REG_DEF_ET,
      REG_DEF_FAST,
      REG_CNT_DECODED, REG_CNT_CRC_PASS, REG_CNT_CRC_FAIL, REG_CNT_EARLY_TERM,
      REG_CNT_ABORTED, REG_CNT_ERRORS:
      mapped = 1'b1;
      default: mapped = 1'b0;
    endcase
  end

  // ==========================================================================
  // Control and ring registers
  // ==========================================================================

  logic [              CTRL_W-1:0] ctrl_q;
  logic [APB_DATA_W-1:BASE_LO_LSB] dec_base_lo_q;
  logic [           BASE_HI_W-1:0] dec_base_hi_q;
  logic [         RING_SIZE_W-1:0] dec_size_q;
  logic [          RING_IDX_W-1:0] dec_tail_q;
  logic [APB_DATA_W-1:BASE_LO_LSB] enc_base_lo_q;
  logic [           BASE_HI_W-1:0] enc_base_hi_q;
  logic [         RING_SIZE_W-1:0] enc_size_q;
  logic [          RING_IDX_W-1:0] enc_tail_q;
  logic [          RING_IDX_W-1:0] dec_mask;
  logic [          RING_IDX_W-1:0] enc_mask;
  logic                            size_ok;

  // A SIZE value outside 1 to 6 is refused with PSLVERR.
  assign size_ok = write_merged[RING_SIZE_W-1:0] >= RING_SIZE_W'(RING_SIZE_LOG2_MIN) &&
                   write_merged[RING_SIZE_W-1:0] <= RING_SIZE_W'(RING_SIZE_LOG2_MAX);
  assign size_error = wr && (paddr_i == REG_DEC_SIZE || paddr_i == REG_ENC_SIZE) && !size_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q        <= '0;
      dec_base_lo_q <= '0;
      dec_base_hi_q <= '0;
      dec_size_q    <= RING_SIZE_W'(1);
      enc_base_lo_q <= '0;
      enc_base_hi_q <= '0;
      enc_size_q    <= RING_SIZE_W'(1);
    end else if (wr) begin
      case (paddr_i)
        REG_CTRL:        ctrl_q <= write_merged[CTRL_W-1:0];
        REG_DEC_BASE_LO: dec_base_lo_q <= write_merged[APB_DATA_W-1:BASE_LO_LSB];
        REG_DEC_BASE_HI: dec_base_hi_q <= write_merged[BASE_HI_W-1:0];
        REG_DEC_SIZE:    if (size_ok) dec_size_q <= write_merged[RING_SIZE_W-1:0];
        REG_ENC_BASE_LO: enc_base_lo_q <= write_merged[APB_DATA_W-1:BASE_LO_LSB];
        REG_ENC_BASE_HI: enc_base_hi_q <= write_merged[BASE_HI_W-1:0];
        REG_ENC_SIZE:    if (size_ok) enc_size_q <= write_merged[RING_SIZE_W-1:0];
        default:         ;
      endcase
    end
  end

  // Each tail is held below its ring's slot count. A TAIL write keeps its
  // value modulo the count, and a SIZE write reduces TAIL in the next cycle.
  assign dec_mask = RING_IDX_W'((1 << dec_size_q) - 1);
  assign enc_mask = RING_IDX_W'((1 << enc_size_q) - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_tail_q <= '0;
      enc_tail_q <= '0;
    end else begin
      if (wr && paddr_i == REG_DEC_TAIL) dec_tail_q <= write_merged[RING_IDX_W-1:0] & dec_mask;
      else dec_tail_q <= dec_tail_q & dec_mask;
      if (wr && paddr_i == REG_ENC_TAIL) enc_tail_q <= write_merged[RING_IDX_W-1:0] & enc_mask;
      else enc_tail_q <= enc_tail_q & enc_mask;
    end
  end

  assign dec_ring_o.enable    = ctrl_q[CTRL_DEC_ENABLE];
  assign dec_ring_o.base      = {dec_base_hi_q, dec_base_lo_q, {BASE_LO_LSB{1'b0}}};
  assign dec_ring_o.size_log2 = dec_size_q;
  assign dec_ring_o.tail      = dec_tail_q;
  assign enc_ring_o.enable    = ctrl_q[CTRL_ENC_ENABLE];
  assign enc_ring_o.base      = {enc_base_hi_q, enc_base_lo_q, {BASE_LO_LSB{1'b0}}};
  assign enc_ring_o.size_log2 = enc_size_q;
  assign enc_ring_o.tail      = enc_tail_q;

  // ==========================================================================
  // Abort
  // ==========================================================================

  logic                  abort_q;
  logic [RING_IDX_W-1:0] abort_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q       <= 1'b0;
      abort_index_q <= '0;
    end else begin
      abort_q <= wr && paddr_i == REG_ABORT && pstrb_i[0];
      if (wr && paddr_i == REG_ABORT && pstrb_i[0]) begin
        abort_index_q <= pwdata_i[ABORT_INDEX_LSB+:RING_IDX_W];
      end
    end
  end

  assign abort_valid_o = abort_q;
  assign abort_index_o = abort_index_q;

  // ==========================================================================
  // Job defaults
  // ==========================================================================

  logic [DEF_LIST_W-1:0] default_list_q;
  logic [     CRC_W-1:0] default_poly_q;
  logic [     CRC_W-1:0] default_init_q;
  logic [ CRC_LEN_W-1:0] default_crc_len_q;
  logic [  OFFSET_W-1:0] default_et_q;
  logic [DEF_FAST_W-1:0] default_fast_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      default_list_q    <= DEF_LIST_W'(DEF_LIST_RESET);
      default_poly_q    <= '0;
      default_init_q    <= '0;
      default_crc_len_q <= '0;
      default_et_q      <= '0;
      default_fast_q    <= '0;
    end else if (wr) begin
      case (paddr_i)
        REG_DEF_LIST:     default_list_q <= write_merged[DEF_LIST_W-1:0];
        REG_DEF_CRC_POLY: default_poly_q <= write_merged;
        REG_DEF_CRC_INIT: default_init_q <= write_merged;
        REG_DEF_CRC_LEN:  default_crc_len_q <= write_merged[CRC_LEN_W-1:0];
        REG_DEF_ET:       default_et_q <= write_merged[OFFSET_W-1:0];
        REG_DEF_FAST:     default_fast_q <= write_merged[DEF_FAST_W-1:0];
        default:          ;
      endcase
    end
  end

  assign defaults_o.l_log2       = default_list_q[DEF_L_LSB+:L_LOG2_W];
  assign defaults_o.m_log2       = default_list_q[DEF_M_LSB+:M_LOG2_W];
  assign defaults_o.q            = default_list_q[DEF_Q_LSB+:Q_W];
  assign defaults_o.crc_len      = default_crc_len_q;
  assign defaults_o.crc_poly     = default_poly_q;
  assign defaults_o.crc_init     = default_init_q;
  assign defaults_o.et_threshold = default_et_q;
  assign defaults_o.fast         = default_fast_q;

  // ==========================================================================
  // Interrupt causes
  // ==========================================================================

  logic [ IRQ_COUNT-1:0] irq_enable_q;
  logic [ IRQ_COUNT-1:0] irq_status_q;
  logic [ IRQ_COUNT-1:0] irq_set;
  logic [ IRQ_COUNT-1:0] irq_clear;
  logic [APB_DATA_W-1:0] write_strobed;

  assign write_strobed = pwdata_i & write_mask;

  always_comb begin
    irq_set                   = '0;
    irq_set[IRQ_DEC_DONE]     = events_i.dec_job_done;
    irq_set[IRQ_ENC_DONE]     = events_i.enc_job_done;
    irq_set[IRQ_JOB_ERROR]    = events_i.job_error;
    irq_set[IRQ_RESULT_ERROR] = events_i.result_write_error;
    irq_set[IRQ_STATUS_ERROR] = events_i.status_write_error;
    irq_set[IRQ_ABORT_MISSED] = events_i.abort_missed;
  end

  assign irq_clear = (wr && paddr_i == REG_IRQ_STATUS) ? write_strobed[IRQ_COUNT-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
      irq_status_q <= '0;
    end else begin
      if (wr && paddr_i == REG_IRQ_ENABLE) begin
        irq_enable_q <= write_merged[IRQ_COUNT-1:0];
      end
      // set wins over clear
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // ==========================================================================
  // Error capture
  // ==========================================================================

  logic                  cap_valid_q;
  logic                  cap_ring_q;
  logic [RING_IDX_W-1:0] cap_index_q;
  logic                  cap_clear;

  assign cap_clear = wr && paddr_i == REG_ERR_CAPTURE && write_strobed[ERRCAP_VALID];

  // The first failure is held until software clears the valid bit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_valid_q <= 1'b0;
      cap_ring_q  <= 1'b0;
      cap_index_q <= '0;
    end else if (events_i.status_write_error && (!cap_valid_q || cap_clear)) begin
      cap_valid_q <= 1'b1;
      cap_ring_q  <= events_i.status_error_ring;
      cap_index_q <= events_i.status_error_index;
    end else if (cap_clear) begin
      cap_valid_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic                                enc_job_error;
  logic [COUNTERS-1:0][CNT_STEP_W-1:0] cnt_step;
  logic [COUNTERS-1:0]                 cnt_clear;
  logic [COUNTERS-1:0][     CNT_W-1:0] cnt_q;
  logic [COUNTERS-1:0][       CNT_W:0] cnt_sum;

  // An encode job error is the job error event that comes with the encode
  // done event. It can arrive with a decode error event, so the error step
  // can be two.
  assign enc_job_error = events_i.enc_job_done && events_i.job_error;

  assign cnt_step[CNT_DECODED] = CNT_STEP_W'(events_i.cand_crc_pass || events_i.cand_crc_fail ||
                                             events_i.cand_early_term);
  assign cnt_step[CNT_PASS] = CNT_STEP_W'(events_i.cand_crc_pass);
  assign cnt_step[CNT_FAIL] = CNT_STEP_W'(events_i.cand_crc_fail);
  assign cnt_step[CNT_ET] = CNT_STEP_W'(events_i.cand_early_term);
  assign cnt_step[CNT_ABORTED] = CNT_STEP_W'(events_i.cand_aborted);
  assign cnt_step[CNT_ERRORS] = CNT_STEP_W'(events_i.cand_error) + CNT_STEP_W'(enc_job_error);

  assign cnt_clear[CNT_DECODED] = wr && paddr_i == REG_CNT_DECODED;
  assign cnt_clear[CNT_PASS] = wr && paddr_i == REG_CNT_CRC_PASS;
  assign cnt_clear[CNT_FAIL] = wr && paddr_i == REG_CNT_CRC_FAIL;
  assign cnt_clear[CNT_ET] = wr && paddr_i == REG_CNT_EARLY_TERM;
  assign cnt_clear[CNT_ABORTED] = wr && paddr_i == REG_CNT_ABORTED;
  assign cnt_clear[CNT_ERRORS] = wr && paddr_i == REG_CNT_ERRORS;

  for (genvar c = 0; c < COUNTERS; c++) begin : g_cnt
    assign cnt_sum[c] = {1'b0, cnt_q[c]} + (CNT_W + 1)'(cnt_step[c]);

    // saturating
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cnt_q[c] <= '0;
      end else if (cnt_clear[c]) begin
        cnt_q[c] <= '0;
      end else if (cnt_step[c] != '0) begin
        cnt_q[c] <= cnt_sum[c][CNT_W] ? '1 : cnt_sum[c][CNT_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic [APB_DATA_W-1:0] status_word;

  always_comb begin
    status_word                  = '0;
    status_word[STATUS_DEC_BUSY] = dec_busy_i;
    status_word[STATUS_ENC_BUSY] = enc_busy_i;
  end

  always_comb begin
    rdata = '0;
    case (paddr_i)
      REG_ID:             rdata = CFY_ID_VALUE;
      REG_CTRL:           rdata = APB_DATA_W'(ctrl_q);
      REG_STATUS:         rdata = status_word;
      REG_IRQ_ENABLE:     rdata = APB_DATA_W'(irq_enable_q);
      REG_IRQ_STATUS:     rdata = APB_DATA_W'(irq_status_q);
      REG_ERR_CAPTURE:    rdata = APB_DATA_W'({cap_index_q, 6'b0, cap_ring_q, cap_valid_q});
      REG_DEC_BASE_LO:    rdata = {dec_base_lo_q, {BASE_LO_LSB{1'b0}}};
      REG_DEC_BASE_HI:    rdata = APB_DATA_W'(dec_base_hi_q);
      REG_DEC_SIZE:       rdata = APB_DATA_W'(dec_size_q);
      REG_DEC_HEAD:       rdata = APB_DATA_W'(dec_state_i.head);
      REG_DEC_TAIL:       rdata = APB_DATA_W'(dec_tail_q);
      REG_DEC_FETCH:      rdata = APB_DATA_W'(dec_state_i.fetch);
      REG_DEC_SEQ:        rdata = APB_DATA_W'(dec_state_i.seq);
      REG_ENC_BASE_LO:    rdata = {enc_base_lo_q, {BASE_LO_LSB{1'b0}}};
      REG_ENC_BASE_HI:    rdata = APB_DATA_W'(enc_base_hi_q);
      REG_ENC_SIZE:       rdata = APB_DATA_W'(enc_size_q);
      REG_ENC_HEAD:       rdata = APB_DATA_W'(enc_state_i.head);
      REG_ENC_TAIL:       rdata = APB_DATA_W'(enc_tail_q);
      REG_ENC_FETCH:      rdata = APB_DATA_W'(enc_state_i.fetch);
      REG_ENC_SEQ:        rdata = APB_DATA_W'(enc_state_i.seq);
      REG_DEF_LIST:       rdata = APB_DATA_W'(default_list_q);
      REG_DEF_CRC_POLY:   rdata = default_poly_q;
      REG_DEF_CRC_INIT:   rdata = default_init_q;
      REG_DEF_CRC_LEN:    rdata = APB_DATA_W'(default_crc_len_q);
      REG_DEF_ET:         rdata = APB_DATA_W'(default_et_q);
      REG_DEF_FAST:       rdata = APB_DATA_W'(default_fast_q);
      REG_CNT_DECODED:    rdata = cnt_q[CNT_DECODED];
      REG_CNT_CRC_PASS:   rdata = cnt_q[CNT_PASS];
      REG_CNT_CRC_FAIL:   rdata = cnt_q[CNT_FAIL];
      REG_CNT_EARLY_TERM: rdata = cnt_q[CNT_ET];
      REG_CNT_ABORTED:    rdata = cnt_q[CNT_ABORTED];
      REG_CNT_ERRORS:     rdata = cnt_q[CNT_ERRORS];
      default:            rdata = '0;
    endcase
  end

  assign prdata_o  = (access && !pwrite_i) ? rdata : '0;
  assign pslverr_o = access && (!mapped || size_error);

  // ==========================================================================
  // Checks
  // ==========================================================================

  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  `CFY_ASSERT(a_apb_hold, psel_i && !penable_i |=> psel_i && penable_i)
  `CFY_ASSERT(a_apb_stable, psel_i && !(penable_i && pready_o) |=> $stable({paddr_i, pwrite_i}))
  `CFY_ASSERT(a_pready_up, pready_o)
  `CFY_ASSERT(a_irq_level, irq_o == |(irq_status_q & irq_enable_q))
  `CFY_ASSERT(a_abort_pulse, abort_valid_o |=> !abort_valid_o || $past(wr))
  `CFY_ASSERT(a_dec_tail_range, $stable(dec_size_q) |-> (dec_tail_q & ~dec_mask) == '0)
  `CFY_ASSERT(a_enc_tail_range, $stable(enc_size_q) |-> (enc_tail_q & ~enc_mask) == '0)
  `CFY_ASSERT_NEVER(a_job_error_alone,
                    events_i.job_error && !(events_i.dec_job_done || events_i.enc_job_done))
  `CFY_ASSERT_NEVER(a_done_both, events_i.dec_job_done && events_i.enc_job_done)
  `CFY_ASSERT_KNOWN(a_ctrl_known, {pready_o, pslverr_o, irq_o, abort_valid_o})

endmodule
