// ============================================================================
// cfy_lpn_merge.sv : bitonic merge unit keeping the best WIDTH keys
// ============================================================================

`include "cfy_assert.svh"

module cfy_lpn_merge #(
    parameter int unsigned WIDTH     = 8,
    parameter int unsigned KEY_W     = 21,
    // bit k places a register after layer k (layer 0 is the half-cleaner)
    parameter int unsigned REG_MASK  = 32'b1010,
    // inputs still need their final layer (adjacent pairs) of the unit before
    parameter bit          PAIRS_IN  = 1'b0,
    // the final layer is left to the next unit, which sets PAIRS_IN
    parameter bit          PAIRS_OUT = 1'b0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  logic                        valid_i,
    input  logic [WIDTH-1:0][KEY_W-1:0] a_i,
    input  logic [WIDTH-1:0][KEY_W-1:0] b_i,
    output logic                        valid_o,
    output logic                        valid_next_o,
    output logic [WIDTH-1:0][KEY_W-1:0] keys_o
);

  localparam int unsigned LAYERS = $clog2(WIDTH) + 1 - 32'(PAIRS_OUT);

  typedef logic [KEY_W-1:0] key_t;
  typedef key_t [WIDTH-1:0] key_vec_t;

  // Layer outputs stay unresolved (value without and with the swap, and the
  // swap flag) until a register, so the next layer can compare ahead
  key_vec_t              keep       [LAYERS];
  key_vec_t              alt        [LAYERS];
  logic     [ WIDTH-1:0] swap       [LAYERS];
  key_vec_t              post_keep  [LAYERS];
  key_vec_t              post_alt   [LAYERS];
  logic     [ WIDTH-1:0] post_swap  [LAYERS];
  logic     [LAYERS-1:0] out_valid;
  logic     [LAYERS-1:0] post_valid;

  key_vec_t              a_keep;
  key_vec_t              a_alt;
  logic     [ WIDTH-1:0] a_swap;
  key_vec_t              b_keep;
  key_vec_t              b_alt;
  logic     [ WIDTH-1:0] b_swap;

  function automatic key_t pick(input key_t keep_value, input key_t alt_value,
                                input logic take_alt);
    return take_alt ? alt_value : keep_value;
  endfunction

  // ==========================================================================
  // Input pairs
  // ==========================================================================

  for (genvar i = 0; i < WIDTH; i++) begin : g_in
    assign a_keep[i] = a_i[i];
    assign b_keep[i] = b_i[i];
    if (PAIRS_IN) begin : g_pair
      assign a_alt[i]  = a_i[i^1];
      assign b_alt[i]  = b_i[i^1];
      assign a_swap[i] = a_i[i|1] < a_i[i&~1];
      assign b_swap[i] = b_i[i|1] < b_i[i&~1];
    end else begin : g_sorted
      assign a_alt[i]  = a_i[i];
      assign b_alt[i]  = b_i[i];
      assign a_swap[i] = 1'b0;
      assign b_swap[i] = 1'b0;
    end
  end

  // ==========================================================================
  // Half-cleaner
  // ==========================================================================

  // B enters reversed, so each pair holds one of the WIDTH best keys
  for (genvar i = 0; i < WIDTH; i++) begin : g_half
    localparam int unsigned J = WIDTH - 1 - i;

    cfy_cmp_swap #(
        .KEY_W(KEY_W),
        .SPEC (PAIRS_IN)
    ) u_cs (
        .e_keep_i(a_keep[i]),
        .e_alt_i (a_alt[i]),
        .e_swap_i(a_swap[i]),
        .f_keep_i(b_keep[J]),
        .f_alt_i (b_alt[J]),
        .f_swap_i(b_swap[J]),
        .e_o     (keep[0][i]),
        .f_o     (alt[0][i]),
        .swap_o  (swap[0][i])
    );
  end
  assign out_valid[0] = valid_i;

  // ==========================================================================
  // Bitonic layers
  // ==========================================================================

  for (genvar k = 1; k < LAYERS; k++) begin : g_layer
    localparam int unsigned DIST = WIDTH >> k;

    for (genvar i = 0; i < WIDTH; i++) begin : g_pair
      if ((i & DIST) == 0) begin : g_cs
        cfy_cmp_swap #(
            .KEY_W(KEY_W),
            .SPEC (!REG_MASK[k-1])
        ) u_cs (
            .e_keep_i(post_keep[k-1][i]),
            .e_alt_i (post_alt[k-1][i]),
            .e_swap_i(post_swap[k-1][i]),
            .f_keep_i(post_keep[k-1][i+DIST]),
            .f_alt_i (post_alt[k-1][i+DIST]),
            .f_swap_i(post_swap[k-1][i+DIST]),
            .e_o     (keep[k][i]),
            .f_o     (alt[k][i]),
            .swap_o  (swap[k][i])
        );

        assign keep[k][i+DIST] = alt[k][i];
        assign alt[k][i+DIST]  = keep[k][i];
        assign swap[k][i+DIST] = swap[k][i];
      end
    end
    assign out_valid[k] = post_valid[k-1];
  end

  // ==========================================================================
  // Stage registers
  // ==========================================================================

  for (genvar k = 0; k < LAYERS; k++) begin : g_stage
    if (REG_MASK[k]) begin : g_reg
      key_vec_t keys_q;
      logic     valid_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= out_valid[k] && !flush_i;
        end
      end

      always_ff @(posedge clk_i) begin
        if (out_valid[k]) begin
          for (int i = 0; i < WIDTH; i++) keys_q[i] <= pick(keep[k][i], alt[k][i], swap[k][i]);
        end
      end

      assign post_keep[k]  = keys_q;
      assign post_alt[k]   = keys_q;
      assign post_swap[k]  = '0;
      assign post_valid[k] = valid_q;
    end else begin : g_wire
      assign post_keep[k]  = keep[k];
      assign post_alt[k]   = alt[k];
      assign post_swap[k]  = swap[k];
      assign post_valid[k] = out_valid[k];
    end
  end

  for (genvar i = 0; i < WIDTH; i++) begin : g_out
    assign keys_o[i] = pick(post_keep[LAYERS-1][i], post_alt[LAYERS-1][i], post_swap[LAYERS-1][i]);
  end
  assign valid_o = post_valid[LAYERS-1];

  // The caller keeps copies of valid_o, loaded from its next value
  assign valid_next_o = out_valid[LAYERS-1] && !flush_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ELAB_ASSERT(g_width_check, WIDTH >= 2 && (WIDTH & (WIDTH - 1)) == 0,
                   "cfy_lpn_merge: WIDTH must be a power of two")
  `CFY_ELAB_ASSERT(g_pairs_check, !PAIRS_OUT || WIDTH >= 4,
                   "cfy_lpn_merge: PAIRS_OUT needs WIDTH of 4 or more")
  `CFY_ELAB_ASSERT(g_last_reg_check, REG_MASK[LAYERS-1],
                   "cfy_lpn_merge: the last layer must end in a register")

  // With PAIRS_OUT only the adjacent pairs may still be out of order
  for (genvar i = 1; i < WIDTH; i++) begin : g_chk
    if (!PAIRS_OUT) begin : g_sorted
      `CFY_ASSERT(a_sorted, valid_o |-> keys_o[i-1] <= keys_o[i])
    end else if (i % 2 == 0) begin : g_pairs
      `CFY_ASSERT(a_pairs_sorted,
                  valid_o |-> keys_o[i-1] <= keys_o[i] && keys_o[i-2] <= keys_o[i]
                  && keys_o[i-1] <= keys_o[i+1] && keys_o[i-2] <= keys_o[i+1])
    end
  end

endmodule
