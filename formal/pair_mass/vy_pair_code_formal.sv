// Proof harness for the exponent range of one pair-mass lane.
module vy_pair_code_formal
  import vy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input jet_t jet_a_i,
    input jet_t jet_b_i
);

  localparam int unsigned CODE_EXP_MAX = (1 << M2_EXP_W) - 2;

  logic valid;
  logic [DETA_W-1:0] deta;
  m2_code_t code;

  vy_pair_mass_pair u_pair (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .jet_a_i(jet_a_i),
      .jet_b_i(jet_b_i),
      .valid_o(valid),
      .deta_o (deta),
      .code_o (code)
  );

  // RESET AT THE START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // PROPERTIES
  // Two 16-bit ETs and the largest angular factor give a code exponent of
  // at most 55, so a valid code never carries the largest exponent below
  // saturation, and the saturation compare of the code stage never decides.
  always_comb begin
    if (!first_q && valid) begin
      assert (code[M2_W-1-:M2_EXP_W] != M2_EXP_W'(CODE_EXP_MAX));
    end
  end

endmodule
