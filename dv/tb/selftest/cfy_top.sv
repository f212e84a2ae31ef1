// ============================================================================
// cfy_top.sv : loopback stand-in used to check the testbench alone
// ============================================================================

module cfy_top
  import cfy_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,

  input  logic [APB_ADDR_W-1:0]     paddr_i,
  input  logic                      psel_i,
  input  logic                      penable_i,
  input  logic                      pwrite_i,
  input  logic [APB_DATA_W-1:0]     pwdata_i,
  input  logic [APB_DATA_W/8-1:0]   pstrb_i,
  input  logic [2:0]                pprot_i,
  output logic [APB_DATA_W-1:0]     prdata_o,
  output logic                      pready_o,
  output logic                      pslverr_o,

  output logic [AXI_ID_W-1:0]       m_axi_awid_o,
  output logic [AXI_ADDR_W-1:0]     m_axi_awaddr_o,
  output logic [AXI_LEN_W-1:0]      m_axi_awlen_o,
  output logic [2:0]                m_axi_awsize_o,
  output logic [1:0]                m_axi_awburst_o,
  output logic                      m_axi_awvalid_o,
  input  logic                      m_axi_awready_i,
  output logic [AXI_DATA_W-1:0]     m_axi_wdata_o,
  output logic [AXI_STRB_W-1:0]     m_axi_wstrb_o,
  output logic                      m_axi_wlast_o,
  output logic                      m_axi_wvalid_o,
  input  logic                      m_axi_wready_i,
  input  logic [AXI_ID_W-1:0]       m_axi_bid_i,
  input  logic [1:0]                m_axi_bresp_i,
  input  logic                      m_axi_bvalid_i,
  output logic                      m_axi_bready_o,
  output logic [AXI_ID_W-1:0]       m_axi_arid_o,
  output logic [AXI_ADDR_W-1:0]     m_axi_araddr_o,
  output logic [AXI_LEN_W-1:0]      m_axi_arlen_o,
  output logic [2:0]                m_axi_arsize_o,
  output logic [1:0]                m_axi_arburst_o,
  output logic                      m_axi_arvalid_o,
  input  logic                      m_axi_arready_i,
  input  logic [AXI_ID_W-1:0]       m_axi_rid_i,
  input  logic [AXI_DATA_W-1:0]     m_axi_rdata_i,
  input  logic [1:0]                m_axi_rresp_i,
  input  logic                      m_axi_rlast_i,
  input  logic                      m_axi_rvalid_i,
  output logic                      m_axi_rready_o,

  input  logic [LLR_TDATA_W-1:0]    s_llr_tdata_i,
  input  logic                      s_llr_tlast_i,
  input  logic [LLR_TUSER_W-1:0]    s_llr_tuser_i,
  input  logic                      s_llr_tvalid_i,
  output logic                      s_llr_tready_o,

  input  logic [ENC_TDATA_W-1:0]    s_enc_tdata_i,
  input  logic [ENC_TKEEP_W-1:0]    s_enc_tkeep_i,
  input  logic                      s_enc_tlast_i,
  input  logic                      s_enc_tvalid_i,
  output logic                      s_enc_tready_o,

  output logic [ENC_TDATA_W-1:0]    m_enc_tdata_o,
  output logic [ENC_TKEEP_W-1:0]    m_enc_tkeep_o,
  output logic                      m_enc_tlast_o,
  output logic                      m_enc_tvalid_o,
  input  logic                      m_enc_tready_i,

  output logic                      irq_o
);

  // ==========================================================================
  // Registers
  // ==========================================================================

  // 0x000-0x0FC scratch, 0x100 copy length and start, 0x104/0x108 source,
  // 0x10C/0x110 destination, 0x114 done and response, 0x118 LLR beats,
  // 0x11C interrupt enable
  typedef enum logic [2:0] {
    COPY_IDLE,
    COPY_AR,
    COPY_R,
    COPY_AW,
    COPY_W,
    COPY_B
  } copy_state_e;

  logic [31:0]       scratch_q [64];
  logic [3:0]        len_q;
  logic [39:0]       source_q;
  logic [39:0]       dest_q;
  logic              done_q;
  logic [1:0]        resp_q;
  logic [31:0]       llr_beats_q;
  logic              irq_enable_q;
  copy_state_e       state_q;
  logic [127:0]      buffer_q [16];
  logic [3:0]        beat_q;
  logic              llr_ready_q;

  logic apb_write;
  logic apb_read;
  logic start_copy;
  logic valid_addr;

  assign apb_write  = psel_i && penable_i && pwrite_i;
  assign apb_read   = psel_i && !pwrite_i;
  assign valid_addr = paddr_i < 12'h120;
  assign start_copy = apb_write && paddr_i == 12'h100 && state_q == COPY_IDLE;
  assign pready_o   = 1'b1;
  assign pslverr_o  = psel_i && penable_i && !valid_addr;

  always_comb begin
    prdata_o = '0;
    if (apb_read && valid_addr) begin
      unique case (paddr_i)
        12'h100: prdata_o = {28'd0, len_q};
        12'h104: prdata_o = source_q[31:0];
        12'h108: prdata_o = {24'd0, source_q[39:32]};
        12'h10C: prdata_o = dest_q[31:0];
        12'h110: prdata_o = {24'd0, dest_q[39:32]};
        12'h114: prdata_o = {29'd0, resp_q, done_q};
        12'h118: prdata_o = llr_beats_q;
        12'h11C: prdata_o = {31'd0, irq_enable_q};
        default: prdata_o = paddr_i[8] ? '0 : scratch_q[paddr_i[7:2]];
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < 64; i++) scratch_q[i] <= '0;
      len_q        <= '0;
      source_q     <= '0;
      dest_q       <= '0;
      irq_enable_q <= 1'b0;
    end else if (apb_write && valid_addr) begin
      unique case (paddr_i)
        12'h100: len_q <= pwdata_i[3:0];
        12'h104: source_q[31:0] <= pwdata_i;
        12'h108: source_q[39:32] <= pwdata_i[7:0];
        12'h10C: dest_q[31:0] <= pwdata_i;
        12'h110: dest_q[39:32] <= pwdata_i[7:0];
        12'h11C: irq_enable_q <= pwdata_i[0];
        default: begin
          if (!paddr_i[8]) begin
            for (int b = 0; b < 4; b++) begin
              if (pstrb_i[b]) scratch_q[paddr_i[7:2]][8*b+:8] <= pwdata_i[8*b+:8];
            end
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Copy engine
  // ==========================================================================

  assign m_axi_arid_o    = AXI_ID_RES;
  assign m_axi_araddr_o  = source_q;
  assign m_axi_arlen_o   = {4'd0, len_q};
  assign m_axi_arsize_o  = 3'd4;
  assign m_axi_arburst_o = 2'd1;
  assign m_axi_arvalid_o = state_q == COPY_AR;
  assign m_axi_rready_o  = state_q == COPY_R;
  assign m_axi_awid_o    = AXI_ID_RES;
  assign m_axi_awaddr_o  = dest_q;
  assign m_axi_awlen_o   = {4'd0, len_q};
  assign m_axi_awsize_o  = 3'd4;
  assign m_axi_awburst_o = 2'd1;
  assign m_axi_awvalid_o = state_q == COPY_AW;
  assign m_axi_wdata_o   = buffer_q[beat_q];
  assign m_axi_wstrb_o   = '1;
  assign m_axi_wlast_o   = beat_q == len_q;
  assign m_axi_wvalid_o  = state_q == COPY_W;
  assign m_axi_bready_o  = state_q == COPY_B;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= COPY_IDLE;
      beat_q  <= '0;
      done_q  <= 1'b0;
      resp_q  <= '0;
    end else begin
      unique case (state_q)
        COPY_IDLE: begin
          if (start_copy) begin
            state_q <= COPY_AR;
            done_q  <= 1'b0;
            resp_q  <= '0;
          end
        end
        COPY_AR: if (m_axi_arready_i) state_q <= COPY_R;
        COPY_R: begin
          if (m_axi_rvalid_i) begin
            buffer_q[beat_q] <= m_axi_rdata_i;
            resp_q           <= resp_q | m_axi_rresp_i;
            beat_q           <= beat_q + 4'd1;
            if (m_axi_rlast_i) begin
              beat_q  <= '0;
              state_q <= COPY_AW;
            end
          end
        end
        COPY_AW: if (m_axi_awready_i) state_q <= COPY_W;
        COPY_W: begin
          if (m_axi_wready_i) begin
            beat_q <= beat_q + 4'd1;
            if (beat_q == len_q) begin
              beat_q  <= '0;
              state_q <= COPY_B;
            end
          end
        end
        COPY_B: begin
          if (m_axi_bvalid_i) begin
            resp_q  <= resp_q | m_axi_bresp_i;
            done_q  <= 1'b1;
            state_q <= COPY_IDLE;
          end
        end
        default: state_q <= COPY_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Streams
  // ==========================================================================

  assign s_llr_tready_o = llr_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      llr_beats_q <= '0;
      llr_ready_q <= 1'b0;
    end else begin
      llr_ready_q <= !llr_ready_q || llr_beats_q[2];
      if (s_llr_tvalid_i && llr_ready_q) llr_beats_q <= llr_beats_q + 32'd1;
    end
  end

  logic enc_full_q;
  logic enc_alive_q;

  assign s_enc_tready_o = enc_alive_q && (!enc_full_q || m_enc_tready_i);
  assign m_enc_tvalid_o = enc_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_alive_q   <= 1'b0;
      enc_full_q    <= 1'b0;
      m_enc_tdata_o <= '0;
      m_enc_tkeep_o <= '0;
      m_enc_tlast_o <= 1'b0;
    end else begin
      enc_alive_q <= 1'b1;
      if (s_enc_tvalid_i && s_enc_tready_o) begin
        enc_full_q    <= 1'b1;
        m_enc_tdata_o <= s_enc_tdata_i;
        m_enc_tkeep_o <= s_enc_tkeep_i;
        m_enc_tlast_o <= s_enc_tlast_i;
      end else if (m_enc_tready_i) begin
        enc_full_q <= 1'b0;
      end
    end
  end

  assign irq_o = done_q && irq_enable_q;

  logic unused;
  assign unused = ^{pprot_i, m_axi_bid_i, m_axi_rid_i, s_llr_tdata_i, s_llr_tlast_i, s_llr_tuser_i,
                    paddr_i[1:0]};

endmodule
