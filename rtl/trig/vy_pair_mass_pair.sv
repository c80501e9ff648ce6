// Mass code and dEta of one jet pair.
`include "vy_assert.svh"

module vy_pair_mass_pair
  import vy_pkg::*;
  import vy_mass_tables_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // The rows arrive as eta positions, looked up once per jet.
    /* verilator lint_off UNUSEDSIGNAL */
    input jet_t     jet_a_i,
    input jet_t     jet_b_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input eta_pos_t position_a_i,
    input eta_pos_t position_b_i,

    output logic                  valid_o,
    output logic     [DETA_W-1:0] deta_o,
    output m2_code_t              code_o
);

  localparam int unsigned PHI_HALF = N_PHI / 2;
  localparam int unsigned PRODUCT_W = 2 * JET_ET_W;
  localparam int unsigned PRODUCT_MANT_W = 24;
  localparam int unsigned PRODUCT_ZEROS_W = $clog2(PRODUCT_W + 1);
  localparam int unsigned FACTOR_MANT_W = M2_MANT_W;
  localparam int unsigned FACTOR_ZEROS_W = $clog2(FACTOR_W + 1);
  localparam int unsigned COS_SHIFT = ALIGN_FRACTION_BITS - COS_FRACTION_BITS;
  localparam int unsigned FULL_W = PRODUCT_MANT_W + FACTOR_MANT_W;
  localparam int unsigned CODE_EXP_W = 8;  // signed, -9 to 59
  localparam int unsigned CODE_EXP_MAX = (1 << M2_EXP_W) - 2;
  // 2 * ET1 * ET2 * factor is below 2^(1 + 32 + 11), so E + 16 is at most 59.
  localparam int unsigned CODE_EXP_LARGEST = PRODUCT_W + FACTOR_W - ALIGN_FRACTION_BITS + M2_BIAS;
  localparam logic [M2_EXP_W-1:0] CODE_EXP_TOP = M2_EXP_W'(CODE_EXP_LARGEST);
  localparam int unsigned FINE_STEPS = 3;  // shifts by 4, 2 and 1

  // Code exponent E + 16 is EXP_OFFSET + top bit of the product - both zero counts.
  localparam int signed EXP_OFFSET = int'(FULL_W - 2) + int'(PRODUCT_W - PRODUCT_MANT_W) +
      int'(FACTOR_W - FACTOR_MANT_W) - int'(ALIGN_FRACTION_BITS) + 1 + int'(M2_BIAS);

  typedef logic signed [CODE_EXP_W-1:0] code_exp_t;

  // STAGE 1: DIFFERENCES, TABLES AND ET PARTIAL PRODUCTS
  // The 16 partial products of the ET product are reduced to a sum and a
  // carry row here and added in the next stage, beside the factor.
  typedef logic [PRODUCT_W-1:0] et_row_t;

  logic                       pair_valid;
  eta_pos_t                   position_diff;
  logic     [      PHI_W-1:0] phi_diff;
  logic     [     DPHI_W-1:0] phi_wrapped;
  logic     [     DETA_W-1:0] deta_index;
  logic     [     DPHI_W-1:0] dphi_index;
  logic                       s1_valid_q;
  logic                       s1_sat_q;
  logic                       s1_product_zero_q;
  logic     [     DETA_W-1:0] s1_deta_q;
  logic     [COSH_MANT_W-1:0] s1_cosh_mant_q;
  logic     [ COSH_EXP_W-1:0] s1_cosh_exp_q;
  logic     [      COS_W-1:0] s1_cos_q;
  et_row_t                    s1_product_sum_q;
  et_row_t                    s1_product_carry_q;

  assign pair_valid = jet_a_i.valid && jet_b_i.valid;
  assign position_diff = (position_a_i > position_b_i) ? position_a_i - position_b_i
                                                       : position_b_i - position_a_i;
  assign phi_diff = (jet_a_i.phi > jet_b_i.phi) ? jet_a_i.phi - jet_b_i.phi
                                                : jet_b_i.phi - jet_a_i.phi;
  assign phi_wrapped = (phi_diff > PHI_W'(PHI_HALF)) ? DPHI_W'(PHI_W'(N_PHI) - phi_diff)
                                                     : DPHI_W'(phi_diff);
  assign deta_index = pair_valid ? DETA_W'(position_diff) : '0;
  assign dphi_index = pair_valid ? phi_wrapped : '0;

  et_row_t [JET_ET_W-1:0] et_partial;
  et_row_t                et_sum;
  et_row_t                et_carry;

  always_comb begin
    for (int i = 0; i < JET_ET_W; i++) begin
      et_partial[i] = jet_b_i.et[i] ? et_row_t'(jet_a_i.et) << i : '0;
    end
  end

  vy_csa_tree #(
      .ROWS (JET_ET_W),
      .WIDTH(PRODUCT_W)
  ) u_et_tree (
      .rows_i (et_partial),
      .sum_o  (et_sum),
      .carry_o(et_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_sat_q          <= 1'b0;
      s1_product_zero_q <= 1'b0;
    end else begin
      s1_sat_q          <= jet_a_i.sat || jet_b_i.sat;
      s1_product_zero_q <= (jet_a_i.et == '0) || (jet_b_i.et == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    s1_deta_q          <= deta_index;
    s1_cosh_mant_q     <= COSH_MANT[deta_index];
    s1_cosh_exp_q      <= COSH_EXP[deta_index];
    s1_cos_q           <= COS_TERM[dphi_index];
    s1_product_sum_q   <= et_sum;
    s1_product_carry_q <= et_carry;
  end

  // STAGE 2: ET PRODUCT AND ANGULAR FACTOR
  // The true product is below 2^32, so the sum of the two rows modulo 2^32 is exact.
  logic                   s2_valid_q;
  logic                   s2_sat_q;
  logic                   s2_product_zero_q;
  et_row_t                s2_product_q;
  logic    [FACTOR_W-1:0] s2_factor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_sat_q          <= 1'b0;
      s2_product_zero_q <= 1'b0;
    end else begin
      s2_sat_q          <= s1_sat_q;
      s2_product_zero_q <= s1_product_zero_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_product_q <= s1_product_sum_q + s1_product_carry_q;
    s2_factor_q       <= (FACTOR_W'(s1_cosh_mant_q) << s1_cosh_exp_q) +
                         (FACTOR_W'(s1_cos_q) << COS_SHIFT);
  end

  // STAGE 3: COARSE NORMALIZE
  // Both normalizing shifts take their wide steps here and their last
  // FINE_STEPS steps (4, 2 and 1) in the next stage. The product enters the
  // shift left-aligned in the wider factor field, so both take one function.
  localparam int unsigned NORM_W = FACTOR_W;
  localparam int unsigned ZEROS_W = FACTOR_ZEROS_W;
  localparam int unsigned PRODUCT_PAD = NORM_W - PRODUCT_W;
  localparam logic [ZEROS_W-1:0] FINE_STEP_SET = ZEROS_W'((1 << FINE_STEPS) - 1);
  // A zero product is forced to a zero code, so the product needs no shift
  // by its full width.
  localparam logic [ZEROS_W-1:0] PRODUCT_STEP_SET = ZEROS_W'((1 << (PRODUCT_ZEROS_W - 1)) - 1);
  localparam logic [ZEROS_W-1:0] FACTOR_STEP_SET = ZEROS_W'((1 << FACTOR_ZEROS_W) - 1);
  localparam logic [ZEROS_W-1:0] PRODUCT_COARSE_SET = PRODUCT_STEP_SET & ~FINE_STEP_SET;
  localparam logic [ZEROS_W-1:0] FACTOR_COARSE_SET = FACTOR_STEP_SET & ~FINE_STEP_SET;

  typedef logic [NORM_W-1:0] norm_t;

  typedef struct packed {
    norm_t              value;
    logic [ZEROS_W-1:0] zeros;
  } normalized_t;

  // Bit n of steps enables the shift by 2^n, widest first
  function automatic normalized_t normalize(input norm_t value, input logic [ZEROS_W-1:0] steps);
    normalized_t result;
    result.value = value;
    result.zeros = '0;
    for (int step = ZEROS_W - 1; step >= 0; step--) begin
      if (steps[step] && (result.value >> (NORM_W - (1 << step))) == '0) begin
        result.value = result.value << (1 << step);
        result.zeros = result.zeros + ZEROS_W'(1 << step);
      end
    end
    return result;
  endfunction

  normalized_t                 product_coarse;
  normalized_t                 factor_coarse;
  logic                        s3_valid_q;
  logic                        s3_force_zero_q;
  logic                        s3_force_ones_q;
  logic        [PRODUCT_W-1:0] s3_product_q;
  logic        [ FACTOR_W-1:0] s3_factor_q;
  code_exp_t                   s3_exp_q;

  assign product_coarse = normalize(norm_t'(s2_product_q) << PRODUCT_PAD, PRODUCT_COARSE_SET);
  assign factor_coarse  = normalize(s2_factor_q, FACTOR_COARSE_SET);

  // The force-zero flags reset set, as they stand with no valid pair in the
  // pipeline.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_force_ones_q <= 1'b0;
      s3_force_zero_q <= 1'b1;
    end else begin
      s3_force_ones_q <= s2_valid_q && s2_sat_q;
      s3_force_zero_q <= !s2_valid_q || s2_product_zero_q || (s2_factor_q == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    s3_product_q <= product_coarse.value[NORM_W-1-:PRODUCT_W];
    s3_factor_q <= factor_coarse.value;
    s3_exp_q <= code_exp_t'(EXP_OFFSET) - code_exp_t'(product_coarse.zeros) -
        code_exp_t'(factor_coarse.zeros);
  end

  // STAGE 4: FINE NORMALIZE AND CODE EXPONENT
  normalized_t                      product_fine;
  normalized_t                      factor_fine;
  logic                             s4_valid_q;
  logic                             s4_force_zero_q;
  logic                             s4_force_ones_q;
  logic        [PRODUCT_MANT_W-1:0] s4_product_mant_q;
  logic        [ FACTOR_MANT_W-1:0] s4_factor_mant_q;
  code_exp_t                        s4_exp_q;

  assign product_fine = normalize(norm_t'(s3_product_q) << PRODUCT_PAD, FINE_STEP_SET);
  assign factor_fine  = normalize(s3_factor_q, FINE_STEP_SET);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_force_ones_q <= 1'b0;
      s4_force_zero_q <= 1'b1;
    end else begin
      s4_force_ones_q <= s3_force_ones_q;
      s4_force_zero_q <= s3_force_zero_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_product_mant_q <= product_fine.value[NORM_W-1-:PRODUCT_MANT_W];
    s4_factor_mant_q <= factor_fine.value[NORM_W-1-:FACTOR_MANT_W];
    s4_exp_q <= s3_exp_q - code_exp_t'(product_fine.zeros) - code_exp_t'(factor_fine.zeros);
  end

  // STAGES 5 AND 6: MANTISSA PRODUCT
  // The 18 partial products are reduced to a sum and a carry row in carry-save
  // form, and the carry-propagate add waits for the next stage. A multiplier
  // with its own final adder in one stage missed the clock.
  typedef logic [FULL_W-1:0] product_row_t;

  product_row_t [FACTOR_MANT_W-1:0] partial;
  product_row_t                     mant_sum;
  product_row_t                     mant_carry;

  always_comb begin
    for (int i = 0; i < FACTOR_MANT_W; i++) begin
      partial[i] = s4_factor_mant_q[i] ? product_row_t'(s4_product_mant_q) << i : '0;
    end
  end

  vy_csa_tree #(
      .ROWS (FACTOR_MANT_W),
      .WIDTH(FULL_W)
  ) u_mant_tree (
      .rows_i (partial),
      .sum_o  (mant_sum),
      .carry_o(mant_carry)
  );

  product_row_t s5_sum_q;
  product_row_t s5_carry_q;
  logic         s5_valid_q;
  logic         s5_force_zero_q;
  logic         s5_force_ones_q;
  code_exp_t    s5_exp_q;
  product_row_t s6_full_q;
  logic         s6_valid_q;
  logic         s6_force_zero_q;
  logic         s6_force_ones_q;
  code_exp_t    s6_exp_q;

  always_ff @(posedge clk_i) begin
    s5_sum_q   <= mant_sum;
    s5_carry_q <= mant_carry;
    s5_exp_q   <= s4_exp_q;
  end

  // The true product is below 2^42, so the sum of the two rows modulo 2^42 is exact.
  always_ff @(posedge clk_i) begin
    s6_full_q <= s5_sum_q + s5_carry_q;
    s6_exp_q  <= s5_exp_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_force_zero_q <= 1'b1;
      s5_force_ones_q <= 1'b0;
      s6_force_zero_q <= 1'b1;
      s6_force_ones_q <= 1'b0;
    end else begin
      s5_force_zero_q <= s4_force_zero_q;
      s5_force_ones_q <= s4_force_ones_q;
      s6_force_zero_q <= s5_force_zero_q;
      s6_force_ones_q <= s5_force_ones_q;
    end
  end

  // STAGE 7: CODE
  logic                      full_top;
  code_exp_t                 code_exp;
  logic      [M2_MANT_W-1:0] code_mant;
  m2_code_t                  code;
  logic                      s7_valid_q;
  m2_code_t                  s7_code_q;

  assign full_top  = s6_full_q[FULL_W-1];
  assign code_exp  = s6_exp_q + code_exp_t'(full_top);
  assign code_mant = full_top ? s6_full_q[FULL_W-1-:M2_MANT_W] : s6_full_q[FULL_W-2-:M2_MANT_W];

  always_comb begin
    if (s6_force_ones_q) begin
      code = M2_SATURATED;
    end else if (s6_force_zero_q || (code_exp < code_exp_t'(1))) begin
      code = '0;
    end else if (code_exp > code_exp_t'(CODE_EXP_MAX)) begin
      code = M2_SATURATED;
    end else begin
      code = {code_exp[M2_EXP_W-1:0], code_mant};
    end
  end

  always_ff @(posedge clk_i) begin
    s7_code_q <= code;
  end

  // VALID PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
      s6_valid_q <= 1'b0;
      s7_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= pair_valid;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
      s6_valid_q <= s5_valid_q;
      s7_valid_q <= s6_valid_q;
    end
  end

  assign valid_o = s7_valid_q;
  assign deta_o  = s1_deta_q;
  assign code_o  = s7_code_q;

  // ASSERTIONS
  `VY_ASSERT(a_deta_in_table, s1_deta_q < DETA_W'(COSH_ENTRIES))
  `VY_ASSERT(a_dphi_in_table, dphi_index < DPHI_W'(COS_ENTRIES))
  `VY_ASSERT(a_product_rows, s1_product_sum_q + s1_product_carry_q == PRODUCT_W'($past(jet_a_i.et)
             ) * PRODUCT_W'($past(jet_b_i.et)))
  `VY_ASSERT(
      a_mantissas_normalized,
      !s4_force_zero_q |-> s4_product_mant_q[PRODUCT_MANT_W-1] && s4_factor_mant_q[FACTOR_MANT_W-1])
  `VY_ASSERT(a_product_normalized,
             !s6_force_zero_q && !s6_force_ones_q |-> s6_full_q[FULL_W-1-:2] != 2'b00)
  `VY_ASSERT(a_code_below_saturation,
             s7_valid_q |-> s7_code_q[M2_W-1-:M2_EXP_W] != M2_EXP_W'(CODE_EXP_MAX))
  `VY_ASSERT(
      a_code_exponent_bound,
      s7_valid_q && (s7_code_q != M2_SATURATED) |-> s7_code_q[M2_W-1-:M2_EXP_W] <= CODE_EXP_TOP)
  `VY_ASSERT_INIT(a_largest_code_fits, CODE_EXP_LARGEST < CODE_EXP_MAX)
  `VY_ASSERT_INIT(a_deta_index_fits, DETA_W == COSH_INDEX_W && DETA_MAX < COSH_ENTRIES)
  `VY_ASSERT_INIT(a_dphi_index_fits, DPHI_W == COS_INDEX_W && DPHI_MAX < COS_ENTRIES)

endmodule
