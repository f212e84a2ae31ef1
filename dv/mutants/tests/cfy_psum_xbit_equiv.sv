// ============================================================================
// cfy_psum_xbit_equiv.sv : x_bit select of cfy_psum, original and m28
// ============================================================================

// The x_bits arms and the x_bit select are copied from cfy_psum, once as
// shipped and once with the m28 fault. The element index b is a free input
// here, so the proof covers every element.
module cfy_psum_xbit_equiv (
    input  logic [1:0] m_log2_i,
    input  logic [3:0] hyp_i,
    input  logic [1:0] b_i,
    output logic       x_bit_o,
    output logic       x_bit_mutant_o
);

  logic [3:0] x_bits;
  logic [3:0] x_bits_mutant;

  always_comb begin
    unique case (m_log2_i)
      2'd0: x_bits = {3'b000, hyp_i[0]};
      2'd1: x_bits = {2'b00, hyp_i[1], ^hyp_i[1:0]};
      default: x_bits = {hyp_i[3], ^hyp_i[3:2], hyp_i[3] ^ hyp_i[1], ^hyp_i};
    endcase
    unique case (m_log2_i)
      2'd0: x_bits_mutant = {3'b000, hyp_i[0]};
      2'd1: x_bits_mutant = {2'b01, hyp_i[1], ^hyp_i[1:0]};
      default: x_bits_mutant = {hyp_i[3], ^hyp_i[3:2], hyp_i[3] ^ hyp_i[1], ^hyp_i};
    endcase
  end

  assign x_bit_o = (m_log2_i == 2'd0) ? x_bits[0]
                 : (m_log2_i == 2'd1) ? x_bits[b_i%2] : x_bits[b_i%4];
  assign x_bit_mutant_o = (m_log2_i == 2'd0) ? x_bits_mutant[0]
                        : (m_log2_i == 2'd1) ? x_bits_mutant[b_i%2] : x_bits_mutant[b_i%4];

endmodule
