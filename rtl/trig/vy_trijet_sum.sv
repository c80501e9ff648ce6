// Trijet code of one triplet from the codes of its three pairs.
`include "vy_assert.svh"

module vy_trijet_sum
  import vy_pkg::*;
#(
    parameter int unsigned MANT_W = M2_MANT_W,
    parameter int unsigned EXP_W  = M2_EXP_W
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                         valid_i,  // in the clock of the pair codes
    input logic [2:0][EXP_W+MANT_W-1:0] code_i,

    output logic [EXP_W+MANT_W-1:0] code_o  // 2 clocks on, 0 in every other clock
);

  localparam int unsigned TERMS = 3;
  localparam int unsigned CODE_W = EXP_W + MANT_W;
  localparam int unsigned SUM_W = MANT_W + 2;
  localparam int unsigned EXP_LIMIT = (1 << EXP_W) - 2;  // largest exponent below saturation

  typedef logic [EXP_W-1:0] exp_t;
  typedef logic [EXP_W:0] exp_wide_t;
  typedef logic [MANT_W-1:0] mant_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [CODE_W-1:0] code_t;

  localparam code_t CODE_SATURATED = '1;

  // STAGE 1: LARGEST EXPONENT AND ALIGNMENT
  // Every ordered exponent difference is formed at once and its borrow is the
  // compare, so the shift of a term waits for no maximum.
  exp_t      [TERMS-1:0]            exponent;
  mant_t     [TERMS-1:0]            mantissa;
  exp_wide_t [TERMS-1:0][TERMS-1:0] difference;  // e_a - e_b, borrow on top
  logic      [TERMS-1:0]            largest;  // one-hot, the first of equals
  exp_t      [TERMS-1:0]            shift;
  mant_t     [TERMS-1:0]            aligned;
  exp_t                             largest_exp;
  logic                             saturated;

  always_comb begin
    for (int n = 0; n < TERMS; n++) begin
      exponent[n] = code_i[n][CODE_W-1-:EXP_W];
      mantissa[n] = code_i[n][MANT_W-1:0];
    end
    for (int a = 0; a < TERMS; a++) begin
      for (int b = 0; b < TERMS; b++) begin
        difference[a][b] = {1'b0, exponent[a]} - {1'b0, exponent[b]};
      end
    end
  end

  always_comb begin
    for (int a = 0; a < TERMS; a++) begin
      largest[a] = 1'b1;
      for (int b = 0; b < TERMS; b++) begin
        if (b < a) largest[a] = largest[a] && difference[b][a][EXP_W];
        if (b > a) largest[a] = largest[a] && !difference[a][b][EXP_W];
      end
    end
  end

  // A shift of MANT_W or more leaves nothing of the term.
  always_comb begin
    largest_exp = '0;
    saturated   = 1'b0;
    for (int n = 0; n < TERMS; n++) begin
      shift[n] = '0;
      for (int a = 0; a < TERMS; a++) begin
        shift[n] = shift[n] | (difference[a][n][EXP_W-1:0] & {EXP_W{largest[a]}});
      end
      aligned[n]  = mantissa[n] >> shift[n];
      largest_exp = largest_exp | (exponent[n] & {EXP_W{largest[n]}});
      saturated   = saturated || (code_i[n] == CODE_SATURATED);
    end
  end

  logic              s1_valid_q;
  logic              s1_saturated_q;
  exp_t              s1_exp_q;
  mant_t [TERMS-1:0] s1_aligned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q     <= 1'b0;
      s1_saturated_q <= 1'b0;
    end else begin
      s1_valid_q     <= valid_i;
      s1_saturated_q <= saturated;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_exp_q     <= largest_exp;
    s1_aligned_q <= aligned;
  end

  // STAGE 2: SUM AND NORMALIZE
  // The exponent steps and their overflow are formed beside the add, and the
  // top two bits of the sum only select among them.
  sum_t      [TERMS-1:0] term;
  sum_t                  total_sum;
  sum_t                  total_carry;
  sum_t                  total;
  logic                  total_zero;
  exp_wide_t [      2:0] exp_step;
  logic      [      2:0] exp_over;
  exp_t                  code_exp;
  logic                  code_over;
  mant_t                 code_mant;
  code_t                 code;
  code_t                 s2_code_q;

  always_comb begin
    for (int n = 0; n < TERMS; n++) begin
      term[n] = sum_t'(s1_aligned_q[n]);
    end
  end

  vy_csa_tree #(
      .ROWS (TERMS),
      .WIDTH(SUM_W)
  ) u_terms (
      .rows_i (term),
      .sum_o  (total_sum),
      .carry_o(total_carry)
  );

  assign total      = total_sum + total_carry;
  assign total_zero = (s1_aligned_q == '0);

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      exp_step[k] = {1'b0, s1_exp_q} + exp_wide_t'(k);
      exp_over[k] = exp_step[k] > exp_wide_t'(EXP_LIMIT);
    end
  end

  always_comb begin
    if (total[SUM_W-1]) begin
      code_exp  = exp_step[2][EXP_W-1:0];
      code_over = exp_over[2];
      code_mant = total[SUM_W-1-:MANT_W];
    end else if (total[SUM_W-2]) begin
      code_exp  = exp_step[1][EXP_W-1:0];
      code_over = exp_over[1];
      code_mant = total[SUM_W-2-:MANT_W];
    end else begin
      code_exp  = exp_step[0][EXP_W-1:0];
      code_over = exp_over[0];
      code_mant = total[MANT_W-1:0];
    end
  end

  always_comb begin
    if (!s1_valid_q) begin
      code = '0;
    end else if (s1_saturated_q) begin
      code = CODE_SATURATED;
    end else if (total_zero) begin
      code = '0;
    end else if (code_over) begin
      code = CODE_SATURATED;
    end else begin
      code = {code_exp, code_mant};
    end
  end

  always_ff @(posedge clk_i) begin
    s2_code_q <= code;
  end

  assign code_o = s2_code_q;

  // ASSERTIONS
  function automatic logic normalized(input code_t value);
    return (value == '0) || value[MANT_W-1];
  endfunction

  `VY_ASSERT_INIT(a_widths, EXP_W >= 2 && MANT_W >= 2)
  `VY_ASSERT(a_one_largest, valid_i |-> $onehot(largest))
  `VY_ASSERT(
      a_sum_fits,
      s1_valid_q |-> total == sum_t'(s1_aligned_q[0]) + sum_t'(s1_aligned_q[1]) + sum_t'(s1_aligned_q[2]))
  `VY_ASSERT(a_idle_zero, !s1_valid_q |=> code_o == '0)
  // Pair codes that are normalized give a normalized trijet code.
  `VY_ASSERT(a_normalized, s1_valid_q && normalized($past(code_i[0])) && normalized(
                           $past(code_i[1])) && normalized($past(code_i[2])) |=> normalized(code_o
                           ) || code_o == CODE_SATURATED)

  for (genvar n = 0; n < TERMS; n++) begin : g_term_check
    `VY_ASSERT(a_largest_unshifted, valid_i && largest[n] |-> shift[n] == '0)
  end

endmodule
