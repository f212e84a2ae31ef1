// ============================================================================
// tb_enc_top.sv : encoder with its job fields as separate ports
// ============================================================================

module tb_enc_top
  import cfy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [ENC_TDATA_W-1:0] s_enc_tdata_i,
    input  logic [ENC_TKEEP_W-1:0] s_enc_tkeep_i,
    input  logic                   s_enc_tlast_i,
    input  logic                   s_enc_tvalid_i,
    output logic                   s_enc_tready_o,

    output logic [ENC_TDATA_W-1:0] m_enc_tdata_o,
    output logic [ENC_TKEEP_W-1:0] m_enc_tkeep_o,
    output logic                   m_enc_tlast_o,
    output logic                   m_enc_tvalid_o,
    input  logic                   m_enc_tready_i,

    input logic                  ftab_wr_valid_i,
    input logic [           2:0] ftab_wr_addr_i,
    input logic [AXI_DATA_W-1:0] ftab_wr_data_i,

    input  logic                          job_valid_i,
    output logic                          job_ready_o,
    input  logic          [    TAG_W-1:0] job_tag_i,
    input  logic                          job_valid_job_i,
    input  logic          [ N_LOG2_W-1:0] job_n_log2_i,
    input  logic          [      K_W-1:0] job_k_i,
    input  logic          [      E_W-1:0] job_e_i,
    input  logic          [          1:0] job_mode_i,
    input  logic          [CRC_LEN_W-1:0] job_crc_len_i,
    input  logic          [    CRC_W-1:0] job_crc_poly_i,
    input  logic          [    CRC_W-1:0] job_crc_init_i,
    input  logic          [     ID_W-1:0] job_id_i,
    input  subblock_map_t                 job_map_i,

    output logic             done_valid_o,
    input  logic             done_ready_i,
    output logic [TAG_W-1:0] done_tag_o,
    output logic [      3:0] done_status_o
);

  enc_job_t  job;
  enc_done_t done;

  always_comb begin
    job           = '0;
    job.tag       = job_tag_i;
    job.valid_job = job_valid_job_i;
    job.n_log2    = job_n_log2_i;
    job.k         = job_k_i;
    job.e         = job_e_i;
    job.mode      = rr_mode_e'(job_mode_i);
    job.crc_len   = job_crc_len_i;
    job.crc_poly  = job_crc_poly_i;
    job.crc_init  = job_crc_init_i;
    job.id        = job_id_i;
    job.map       = job_map_i;
  end

  assign done_tag_o    = done.tag;
  assign done_status_o = done.status;

  cfy_enc u_enc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_enc_tdata_i  (s_enc_tdata_i),
      .s_enc_tkeep_i  (s_enc_tkeep_i),
      .s_enc_tlast_i  (s_enc_tlast_i),
      .s_enc_tvalid_i (s_enc_tvalid_i),
      .s_enc_tready_o (s_enc_tready_o),
      .m_enc_tdata_o  (m_enc_tdata_o),
      .m_enc_tkeep_o  (m_enc_tkeep_o),
      .m_enc_tlast_o  (m_enc_tlast_o),
      .m_enc_tvalid_o (m_enc_tvalid_o),
      .m_enc_tready_i (m_enc_tready_i),
      .ftab_wr_valid_i(ftab_wr_valid_i),
      .ftab_wr_addr_i (ftab_wr_addr_i),
      .ftab_wr_data_i (ftab_wr_data_i),
      .job_valid_i    (job_valid_i),
      .job_ready_o    (job_ready_o),
      .job_i          (job),
      .done_valid_o   (done_valid_o),
      .done_ready_i   (done_ready_i),
      .done_o         (done)
  );

endmodule
