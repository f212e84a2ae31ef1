// ============================================================================
// cfy_jobq_fload.sv : frozen-set load into the mask table
// ============================================================================

`include "cfy_assert.svh"

module cfy_jobq_fload
  import cfy_pkg::*;
#(
    parameter  int unsigned FRZ_ENTRIES = 8,
    localparam int unsigned FRZ_W       = $clog2(FRZ_ENTRIES),
    localparam int unsigned ROW_W       = FRZ_W + FTAB_ROW_W
) (
    input logic clk_i,
    input logic rst_ni,

    // candidate leaving the evaluate stage with its token
    input  logic                          issue_i,
    input  cand_status_e                  status_i,
    input  logic         [     FRZ_W-1:0] entry_i,
    input  logic         [           3:0] beats_i,
    input  logic         [RING_IDX_W-1:0] slot_i,
    output logic                          free_o,

    // aborted slots, including an abort taken in this cycle
    input logic [RING_MAX-1:0] aborted_i,

    // cache entries held by the load and by the pending load
    output logic             pin_valid_o,
    output logic [FRZ_W-1:0] pin_idx_o,
    output logic             pend_pin_valid_o,
    output logic [FRZ_W-1:0] pend_pin_idx_o,

    // staged frozen sets
    output logic                  stage_re_o,
    output logic [     ROW_W-1:0] stage_raddr_o,
    input  logic [AXI_DATA_W-1:0] stage_rdata_i,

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

    output logic busy_o
);

  typedef enum logic [1:0] {
    L_IDLE,
    L_WAIT,
    L_COPY,
    L_TOKEN
  } load_e;

  // ==========================================================================
  // Load and pending register
  // ==========================================================================

  load_e                         load_q;
  logic                          load_accept;
  logic                          pend_valid_q;
  logic                          table_valid_q;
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

  // The next candidate enters the load stage in the cycle its table token
  // leaves.
  // A candidate whose frozen-set load cannot start yet waits in the pending
  // register, so that its token does not wait for the table half that the
  // load ahead of it needs.
  assign load_accept = load_q == L_IDLE || (load_q == L_TOKEN && (!table_valid_q || table_ready_i));
  assign free_o = !pend_valid_q || load_accept;

  assign pin_valid_o = load_q != L_IDLE && ld_status_q == CST_CRC_PASS;
  assign pin_idx_o = ld_entry_q;
  assign pend_pin_valid_o = pend_valid_q && pend_status_q == CST_CRC_PASS;
  assign pend_pin_idx_o = pend_entry_q;
  assign load_from_pend = pend_valid_q && load_accept;
  assign load_start = load_from_pend || (issue_i && load_accept);
  assign half_pick = !half_free_q[0];
  assign stage_re_o = load_q == L_COPY;
  assign stage_raddr_o = {ld_entry_q, ld_row_q};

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
      wr_valid_q <= stage_re_o;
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
        ld_status_q <= load_from_pend ? pend_status_q : status_i;
        ld_entry_q  <= load_from_pend ? pend_entry_q : entry_i;
        ld_beats_q  <= load_from_pend ? pend_beats_q : beats_i;
        ld_slot_q   <= load_from_pend ? pend_slot_q : slot_i;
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
      if (issue_i && !(load_accept && !pend_valid_q)) begin
        pend_valid_q  <= 1'b1;
        pend_status_q <= status_i;
        pend_entry_q  <= entry_i;
        pend_beats_q  <= beats_i;
        pend_slot_q   <= slot_i;
      end
    end
  end

  assign ftab_wr_valid_o = wr_valid_q;
  assign ftab_wr_half_o  = ld_half_q;
  assign ftab_wr_addr_o  = wr_addr_q;
  assign ftab_wr_data_o  = stage_rdata_i;
  assign table_valid_o   = table_valid_q;
  assign table_o         = table_q;

  assign busy_o          = load_q != L_IDLE || pend_valid_q || table_valid_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `CFY_ASSERT_STABLE_HS(a_table_hs, table_valid_o, table_ready_i, table_o)
  `CFY_ASSERT_NEVER(a_release_free, table_release_i && half_free_q[table_release_half_i])
  `CFY_ASSERT_NEVER(a_write_free, ftab_wr_valid_o && half_free_q[ftab_wr_half_o])
  `CFY_ASSERT_NEVER(a_issue_full, issue_i && !free_o)
  `CFY_ASSERT_KNOWN(a_ctrl_known, {load_q, pend_valid_q, table_valid_o, ftab_wr_valid_o})
  `CFY_COVER(c_load_pending, issue_i && !load_accept)

endmodule
