// ============================================================================
// cfy_lpn_merge.sv : bitonic merge unit keeping the best WIDTH keys
// ============================================================================

`include "cfy_assert.svh"

module cfy_lpn_merge #(
    parameter int unsigned WIDTH    = 8,
    parameter int unsigned KEY_W    = 21,
    // bit k places a register after layer k (layer 0 is the half-cleaner)
    parameter int unsigned REG_MASK = 32'b1010
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  logic                        valid_i,
    input  logic [WIDTH-1:0][KEY_W-1:0] a_i,
    input  logic [WIDTH-1:0][KEY_W-1:0] b_i,
    output logic                        valid_o,
    output logic [WIDTH-1:0][KEY_W-1:0] keys_o
);

  localparam int unsigned LAYERS = $clog2(WIDTH) + 1;

  typedef logic [WIDTH-1:0][KEY_W-1:0] key_vec_t;

  key_vec_t              layer_out  [LAYERS];
  key_vec_t              layer_post [LAYERS];
  logic     [LAYERS-1:0] out_valid;
  logic     [LAYERS-1:0] post_valid;

  // ==========================================================================
  // Half-cleaner
  // ==========================================================================

  // B enters reversed, so each pair holds one of the WIDTH best keys
  for (genvar i = 0; i < WIDTH; i++) begin : g_half
    assign layer_out[0][i] = (b_i[WIDTH-1-i] < a_i[i]) ? b_i[WIDTH-1-i] : a_i[i];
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
            .KEY_W(KEY_W)
        ) u_cs (
            .a_i   (layer_post[k-1][i]),
            .b_i   (layer_post[k-1][i+DIST]),
            .low_o (layer_out[k][i]),
            .high_o(layer_out[k][i+DIST])
        );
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
          keys_q <= layer_out[k];
        end
      end

      assign layer_post[k] = keys_q;
      assign post_valid[k] = valid_q;
    end else begin : g_wire
      assign layer_post[k] = layer_out[k];
      assign post_valid[k] = out_valid[k];
    end
  end

  assign keys_o  = layer_post[LAYERS-1];
  assign valid_o = post_valid[LAYERS-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ELAB_ASSERT(g_width_check, WIDTH >= 2 && (WIDTH & (WIDTH - 1)) == 0,
                   "cfy_lpn_merge: WIDTH must be a power of two")

  for (genvar i = 1; i < WIDTH; i++) begin : g_chk
    `CFY_ASSERT(a_sorted, valid_o |-> keys_o[i-1] <= keys_o[i])
  end

endmodule
