// ============================================================================
// cfy_ptr_chk_all.sv : path ownership checker of cfy_ptr, every level
// ============================================================================

module cfy_ptr_chk_all
  import cfy_pkg::*;
#(
    parameter int unsigned SLOTS       = LMAX,
    parameter int unsigned LEVEL_COUNT = LEVELS
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic                                                 cand_start_i,
    input logic                                                 surv_valid_i,
    input survivor_t [  SLOTS-1:0]                              surv_i,
    input logic                                                 surv_all_frozen_i,
    input logic                                                 level_written_i,
    input logic      [LEVEL_W-1:0]                              level_written_level_i,
    input logic      [  SLOTS-1:0][     SLOT_W-1:0]             slot_of_pos_o,
    input logic      [  SLOTS-1:0][LEVEL_COUNT-1:0][SLOT_W-1:0] rd_ptr_o
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned DATA_W = COUNT_W + SLOT_W;

  // Every write of a slot gets data no other write has, so a pointer to the
  // wrong slot or to stale data reads a different value.
  logic [COUNT_W-1:0] writes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) writes_q <= '0;
    else if (level_written_i) writes_q <= writes_q + 1'b1;
  end

  for (genvar l = 0; l < LEVEL_COUNT; l++) begin : g_level
    logic [SLOTS-1:0][DATA_W-1:0] write_data;
    logic [SLOTS-1:0]             live_unused;

    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      assign write_data[s] = {writes_q, SLOT_W'(s)};
    end

    cfy_ptr_chk #(
        .SLOTS      (SLOTS),
        .LEVEL_COUNT(LEVEL_COUNT),
        .DATA_W     (DATA_W)
    ) u_chk (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .cand_start_i         (cand_start_i),
        .surv_valid_i         (surv_valid_i),
        .surv_i               (surv_i),
        .surv_all_frozen_i    (surv_all_frozen_i),
        .level_written_i      (level_written_i),
        .level_written_level_i(level_written_level_i),
        .slot_of_pos_o        (slot_of_pos_o),
        .rd_ptr_o             (rd_ptr_o),
        .watch_level_i        (LEVEL_W'(l)),
        .write_data_i         (write_data),
        .live_o               (live_unused)
    );
  end

endmodule
