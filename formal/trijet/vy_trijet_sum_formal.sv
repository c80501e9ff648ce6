// Proof harness of the trijet sum at a reduced width against the code rule.
module vy_trijet_sum_formal #(
    parameter int unsigned MANT_W = 6,
    parameter int unsigned EXP_W  = 4
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         valid_i,
    input logic [2:0][EXP_W+MANT_W-1:0] code_i
);

  localparam int unsigned CODE_W = EXP_W + MANT_W;
  localparam int unsigned EXP_LIMIT = (1 << EXP_W) - 2;
  localparam int unsigned AGE_MAX = 3;

  typedef logic [CODE_W-1:0] code_t;

  code_t code;

  // Every input is free, including codes that no pair gives (unnormalized
  // mantissas and exponents up to the top of the field).
  vy_trijet_sum #(
      .MANT_W(MANT_W),
      .EXP_W (EXP_W)
  ) u_sum (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .code_i (code_i),
      .code_o (code)
  );

  // RESET AT THE START
  logic [1:0] age_q = '0;

  always_ff @(posedge clk_i) begin
    if (age_q != 2'(AGE_MAX)) age_q <= age_q + 2'd1;
  end

  always_comb begin
    assume (rst_ni == (age_q != '0));
  end

  // INPUTS TWO CLOCKS BACK
  logic        valid_q1;
  logic        valid_q2;
  code_t [2:0] code_q1;
  code_t [2:0] code_q2;

  always_ff @(posedge clk_i) begin
    valid_q1 <= valid_i;
    code_q1  <= code_i;
    valid_q2 <= valid_q1;
    code_q2  <= code_q1;
  end

  // REFERENCE
  // The rule as written: largest exponent, alignment with the shifted-out
  // bits dropped, a plain integer sum, a right shift of 0 to 2, and all ones
  // for a saturated input or an exponent past the limit.
  int unsigned ref_top;
  int unsigned ref_total;
  int unsigned ref_step;
  int unsigned ref_exp;
  logic        ref_saturated;
  logic        ref_dropped;
  logic        ref_overflow;
  code_t       ref_code;

  always_comb begin
    int unsigned exponent;
    int unsigned mantissa;
    ref_top = 0;
    ref_saturated = 1'b0;
    for (int n = 0; n < 3; n++) begin
      exponent = 32'(code_q2[n] >> MANT_W);
      if (exponent > ref_top) ref_top = exponent;
      if (code_q2[n] == {CODE_W{1'b1}}) ref_saturated = 1'b1;
    end
    ref_total   = 0;
    ref_dropped = 1'b0;
    for (int n = 0; n < 3; n++) begin
      exponent = 32'(code_q2[n] >> MANT_W);
      mantissa = 32'(code_q2[n] % (1 << MANT_W));
      if (ref_top - exponent >= MANT_W) begin
        if (mantissa != 0) ref_dropped = 1'b1;
      end else begin
        ref_total = ref_total + mantissa / (1 << (ref_top - exponent));
      end
    end
    if (ref_total >= (1 << (MANT_W + 1))) begin
      ref_step = 2;
    end else if (ref_total >= (1 << MANT_W)) begin
      ref_step = 1;
    end else begin
      ref_step = 0;
    end
    ref_exp = ref_top + ref_step;
    ref_overflow = ref_exp > EXP_LIMIT;
    if (!valid_q2 || (!ref_saturated && ref_total == 0)) begin
      ref_code = '0;
    end else if (ref_saturated || ref_overflow) begin
      ref_code = '1;
    end else begin
      ref_code = code_t'(ref_exp * (1 << MANT_W) + ref_total / (1 << ref_step));
    end
  end

  // PROPERTIES
  always_comb begin
    if (age_q == 2'(AGE_MAX)) begin
      assert (code == ref_code);
    end
  end

  // COVERS
  logic live;

  assign live = (age_q == 2'(AGE_MAX)) && valid_q2 && !ref_saturated && ref_total != 0;

  always_comb begin
    if (live && !ref_overflow) begin
      cover (ref_step == 0);
      cover (ref_step == 1);
      cover (ref_step == 2);
      cover (ref_dropped);
    end
    if (age_q == 2'(AGE_MAX) && valid_q2) begin
      cover (ref_saturated);
    end
    if (live) begin
      cover (ref_overflow && ref_step == 0);
      cover (ref_overflow && ref_step == 2);
    end
  end

endmodule
