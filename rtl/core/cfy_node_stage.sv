// ============================================================================
// cfy_node_stage.sv : fast-node staging register and its hand-off
// ============================================================================

`include "cfy_assert.svh"

module cfy_node_stage
  import cfy_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      cand_start_i,
    input  logic        [   L_LOG2_W-1:0]             l_log2_i,
    // node at its end
    input  logic                                      write_i,
    input  node_class_e                               kind_i,
    input  logic        [    LEVEL_W-1:0]             level_i,
    input  logic        [NODE_SIZE_W-1:0]             size_log2_i,
    input  logic        [      POS_W-1:0]             base_i,
    input  logic                                      last_i,
    input  logic        [       LMAX-1:0]             active_i,
    input  logic        [       LMAX-1:0][SLOT_W-1:0] origin_i,
    input  logic        [      LANES-1:0]             x_i,
    input  logic        [       LMAX-1:0]             rep_value_i,
    // hand-off to cfy_path and cfy_crc
    input  logic                                      path_taken_i,
    input  logic                                      crc_taken_i,
    output logic                                      done_o,
    output logic                                      valid_o,
    output node_stage_t                               stage_o
);

  // ==========================================================================
  // Record
  // ==========================================================================

  // The codeword of position p arrives in bits p * W to p * W + W - 1. Its u
  // bits come from the butterfly within those W bits: the bits beyond the
  // node are zero, so the layers above nu change nothing there.
  logic        [LANES-1:0] u_blocks;
  node_stage_t             stage_d;

  always_comb begin
    u_blocks = x_i;
    for (int d = 0; d < LANE_IDX_W; d++) begin
      if (d < 32'(LANE_IDX_W) - 32'(l_log2_i)) begin
        for (int k = 0; k < LANES; k++) begin
          if (((k >> d) & 1) == 0) begin
            u_blocks[k] = u_blocks[k] ^ u_blocks[k+(1<<d)];
          end
        end
      end
    end
  end

  always_comb begin
    stage_d.kind      = kind_i;
    stage_d.level     = level_i;
    stage_d.size_log2 = size_log2_i;
    stage_d.base      = base_i;
    stage_d.last      = last_i;
    stage_d.active    = active_i;
    stage_d.origin    = origin_i;
    stage_d.u         = '0;
    stage_d.x         = '0;
    if (kind_i == NODE_RATE1 || kind_i == NODE_SPC) begin
      for (int l = 0; l <= LOG2_LMAX; l++) begin
        if (l_log2_i == L_LOG2_W'(l)) begin
          for (int p = 0; p < (1 << l); p++) begin
            for (int e = 0; e < (LANES >> l); e++) begin
              stage_d.x[p][e] = x_i[p*(LANES>>l)+e];
              stage_d.u[p][e] = u_blocks[p*(LANES>>l)+e];
            end
          end
        end
      end
    end else if (kind_i == NODE_REP) begin
      for (int p = 0; p < LMAX; p++) begin
        stage_d.x[p][0] = rep_value_i[p];
        stage_d.u[p][0] = rep_value_i[p];
      end
    end
  end

  // ==========================================================================
  // Hand-off
  // ==========================================================================

  node_stage_t stage_q;
  logic        valid_q;
  logic        done_q;
  logic        path_taken_q;
  logic        crc_taken_q;
  logic        free;

  // The two units take the record in either order, or in one cycle
  assign free = valid_q && (path_taken_q || path_taken_i) && (crc_taken_q || crc_taken_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= 1'b0;
      done_q       <= 1'b0;
      path_taken_q <= 1'b0;
      crc_taken_q  <= 1'b0;
    end else if (cand_start_i) begin
      valid_q      <= 1'b0;
      done_q       <= 1'b0;
      path_taken_q <= 1'b0;
      crc_taken_q  <= 1'b0;
    end else begin
      done_q <= write_i;
      if (write_i) begin
        valid_q      <= 1'b1;
        path_taken_q <= 1'b0;
        crc_taken_q  <= 1'b0;
      end else if (free) begin
        valid_q      <= 1'b0;
        path_taken_q <= 1'b0;
        crc_taken_q  <= 1'b0;
      end else begin
        path_taken_q <= path_taken_q || path_taken_i;
        crc_taken_q  <= crc_taken_q || crc_taken_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      stage_q <= stage_d;
    end
  end

  assign done_o  = done_q;
  assign valid_o = valid_q;
  assign stage_o = stage_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ASSERT_NEVER(a_stage_full, write_i && valid_q)
  `CFY_ASSERT_NEVER(a_path_taken_idle, path_taken_i && (!valid_q || path_taken_q))
  `CFY_ASSERT_NEVER(a_crc_taken_idle, crc_taken_i && (!valid_q || crc_taken_q))
  `CFY_ASSERT(a_done_with_valid, done_q |-> valid_q)
  `CFY_ASSERT(a_held, valid_q && !free && !cand_start_i |=> valid_q && $stable(stage_q))
  `CFY_ASSERT_KNOWN(a_known_ctrl, {write_i, path_taken_i, crc_taken_i, valid_q, done_q})

  `CFY_COVER(c_taken_together, path_taken_i && crc_taken_i)

endmodule
