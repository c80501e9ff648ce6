// Proof harness for the exponent range of one pair-mass lane.
module vy_pair_code_formal
  import vy_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input jet_t     jet_a_i,
    input jet_t     jet_b_i,
    input eta_pos_t position_a_i,
    input eta_pos_t position_b_i
);

  localparam int unsigned CODE_EXP_MAX = (1 << M2_EXP_W) - 2;
  localparam int unsigned CODE_EXP_LARGEST = 59;

  logic valid;
  logic [DETA_W-1:0] deta;
  m2_code_t code;
  logic [M2_EXP_W-1:0] code_exp;

  // The positions are free, which also covers the differences above 95 that
  // no pair of rows gives.
  vy_pair_mass_pair u_pair (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .jet_a_i     (jet_a_i),
      .jet_b_i     (jet_b_i),
      .position_a_i(position_a_i),
      .position_b_i(position_b_i),
      .valid_o     (valid),
      .deta_o      (deta),
      .code_o      (code)
  );

  assign code_exp = code[M2_W-1-:M2_EXP_W];

  // RESET AT THE START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // PROPERTIES
  // Two 16-bit ETs and the largest angular factor, about 1,944, give a value
  // below 2^44 and a code exponent of at most 59. A valid code below
  // saturation therefore never carries exponent 62, and the saturation
  // compare of the code stage never decides.
  always_comb begin
    if (!first_q && valid) begin
      assert (code_exp != M2_EXP_W'(CODE_EXP_MAX));
      if (code != M2_SATURATED) begin
        assert (code_exp <= M2_EXP_W'(CODE_EXP_LARGEST));
      end
    end
  end

  // COVERS
  // The bound is reached, at dEta 95 as well, and a saturated jet still
  // gives all ones.
  always_comb begin
    if (!first_q && valid) begin
      cover (code_exp == M2_EXP_W'(CODE_EXP_LARGEST));
      cover (deta == DETA_W'(DETA_MAX) && code != '0 && code != M2_SATURATED);
      cover (code == M2_SATURATED);
    end
  end

endmodule
