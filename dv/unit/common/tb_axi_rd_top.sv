// ============================================================================
// tb_axi_rd_top.sv : cfy_axi_rd with four ports for its bench
// ============================================================================

module tb_axi_rd_top
  import cfy_pkg::*;
#(
    parameter int unsigned D0 = 16,
    parameter int unsigned D1 = 32,
    parameter int unsigned D2 = 32,
    parameter int unsigned D3 = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [3:0]                 req_valid_i,
    output logic [3:0]                 req_ready_o,
    input  logic [3:0][AXI_ADDR_W-1:0] req_addr_i,
    input  logic [3:0][           8:0] req_beats_i,

    output logic [3:0]                 rd_valid_o,
    input  logic [3:0]                 rd_ready_i,
    output logic [3:0][AXI_DATA_W-1:0] rd_data_o,
    output logic [3:0]                 rd_last_o,
    output logic [3:0]                 rd_error_o,

    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o
);

  cfy_axi_rd #(
      .PORTS (4),
      .DEPTHS('{D0, D1, D2, D3}),
      .BURSTS(4)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready_o),
      .req_addr_i     (req_addr_i),
      .req_beats_i    (req_beats_i),
      .rd_valid_o     (rd_valid_o),
      .rd_ready_i     (rd_ready_i),
      .rd_data_o      (rd_data_o),
      .rd_last_o      (rd_last_o),
      .rd_error_o     (rd_error_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

endmodule
