// HT, missing HT, its direction and threshold bits for the event jet list.
`include "vy_assert.svh"

module vy_energy_sums
  import vy_pkg::*;
  import vy_trig_tables_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input sums_settings_t [1:0] settings_i,

    input logic       list_valid_i,
    input event_tag_t list_tag_i,
    // The saturation flag takes no part in the sums.
    /* verilator lint_off UNUSEDSIGNAL */
    input jet_list_t  list_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic       sums_valid_o,
    output event_tag_t sums_tag_o,
    output sums_t      sums_o
);

  localparam int unsigned N_STAGES = LAT_PAIR;
  localparam int unsigned TRIG_SHIFT = 16;  // tables hold 1.0 as 65,536
  localparam int unsigned BIASED_W = TRIG_SHIFT + 1;  // 2^16 - C, 62 to 131,010
  localparam int unsigned PROD_W = JET_ET_W + BIASED_W;  // 33
  localparam int unsigned SUM_W = PROD_W + 4;  // 12 terms
  localparam int unsigned N_PRODUCT_ROWS = 2 * N_JETS;
  localparam int unsigned PHI_HALF = N_PHI / 2;  // cos(x + pi) = -cos(x)
  localparam int unsigned PHI_QUARTER = N_PHI / 4;  // sin(x) = cos(x - pi/2)
  localparam int unsigned FOLD_W = $clog2(PHI_QUARTER);  // 0 to 17
  localparam int unsigned SQ_LOW_W = 11;
  localparam int unsigned SQ_HIGH_W = MHT_W - SQ_LOW_W;
  localparam int unsigned SQ_PP_LOW_W = MHT_W + SQ_LOW_W;
  localparam int unsigned SQ_PP_HIGH_W = MHT_W + SQ_HIGH_W;
  localparam int unsigned SQ_W = MHT2_W - 1;
  localparam int unsigned MHT2_LOW_W = 20;
  localparam int unsigned HT2_W = JET_ET_W + 1;
  localparam int unsigned HT3_W = JET_ET_W + 2;
  localparam int unsigned MHT_STAGE = 6;
  localparam int unsigned ANGLE_STAGE = N_STAGES - 1;

  typedef logic [BIASED_W-1:0] biased_t;
  typedef logic [PROD_W-1:0] prod_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [MHT_W-1:0] high_t;
  typedef logic signed [MHT_W-1:0] mht_t;
  typedef logic [TRIG_SHIFT-1:0] magnitude_t;
  typedef magnitude_t [(1 << FOLD_W)-1:0] quarter_table_t;  // zero past entry 17

  // Place of a table entry in the first quarter, where the cosine is
  // positive, and the sign of the entry.
  typedef struct packed {
    logic none;  // phi above 71, entry zero
    logic negative;
    logic [FOLD_W-1:0] index;
  } fold_t;

  function automatic fold_t fold(input phi_t phi);
    phi_t  half;
    logic  upper;
    fold_t result;
    upper = phi >= PHI_W'(PHI_HALF);
    half = upper ? phi - PHI_W'(PHI_HALF) : phi;
    result.none = phi >= PHI_W'(N_PHI);
    if (half >= PHI_W'(PHI_QUARTER)) begin
      result.negative = !upper;
      result.index = FOLD_W'(PHI_W'(PHI_HALF - 1) - half);
    end else begin
      result.negative = upper;
      result.index = FOLD_W'(half);
    end
    return result;
  endfunction

  function automatic phi_t sine_phi(input phi_t phi);
    return (phi >= PHI_W'(PHI_QUARTER)) ? phi - PHI_W'(PHI_QUARTER)
                                        : phi + PHI_W'(N_PHI - PHI_QUARTER);
  endfunction

  function automatic fold_t sine_fold(input phi_t phi);
    fold_t result;
    result = fold(sine_phi(phi));
    result.none = phi >= PHI_W'(N_PHI);
    return result;
  endfunction

  function automatic quarter_table_t quarter_table(input logic complement);
    quarter_table_t entries;
    entries = '0;
    for (int r = 0; r < PHI_QUARTER; r++) begin
      entries[r] = complement ? magnitude_t'((1 << TRIG_SHIFT) - int'(MHT_COS[r]))
                              : magnitude_t'(MHT_COS[r]);
    end
    return entries;
  endfunction

  localparam quarter_table_t MAGNITUDE = quarter_table(1'b0);  // C
  localparam quarter_table_t COMPLEMENT = quarter_table(1'b1);  // 2^16 - C

  // 2^16 - C and 2^16 - S of a folded phi
  function automatic biased_t biased(input fold_t folded);
    if (folded.none) begin
      return biased_t'(1 << TRIG_SHIFT);
    end else if (folded.negative) begin
      return {1'b1, MAGNITUDE[folded.index]};
    end else begin
      return {1'b0, COMPLEMENT[folded.index]};
    end
  endfunction

  // Every entry of both tables equals its folded first-quarter entry, and
  // those lie in 1 to 65,535.
  function automatic logic tables_fold();
    logic fit;
    fold_t cos_fold;
    fold_t sin_fold;
    int cos_value;
    int sin_value;
    fit = 1'b1;
    for (int r = 0; r < PHI_QUARTER; r++) begin
      fit = fit && (int'(MHT_COS[r]) > 0) && (int'(MHT_COS[r]) < (1 << TRIG_SHIFT));
    end
    for (int p = 0; p < N_PHI; p++) begin
      cos_fold = fold(PHI_W'(p));
      sin_fold = sine_fold(PHI_W'(p));
      cos_value = int'(MAGNITUDE[cos_fold.index]);
      sin_value = int'(MAGNITUDE[sin_fold.index]);
      fit = fit && !cos_fold.none && !sin_fold.none
          && (int'(MHT_COS[p]) == (cos_fold.negative ? -cos_value : cos_value))
          && (int'(MHT_SIN[p]) == (sin_fold.negative ? -sin_value : sin_value));
    end
    return fit;
  endfunction

  // EVENT PIPE
  typedef struct packed {
    logic valid;
    event_tag_t tag;
  } stage_t;

  // Only the stages that pick a settings bank or load the output are read.
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t [N_STAGES:1] stage_q;
  /* verilator lint_on UNUSEDSIGNAL */

  vy_delay #(
      .WIDTH($bits(stage_t)),
      .DEPTH(N_STAGES)
  ) u_stage_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({list_valid_i, list_tag_i}),
      .taps_o(stage_q)
  );

  // JET SELECTION
  jet_et_t ht_jet_threshold;
  row_t ht_eta_min;
  row_t ht_eta_max;
  logic [N_JETS-1:0] take;
  jet_et_t [N_JETS-1:0] et1_q;
  phi_t [N_JETS-1:0] phi1_q;

  assign ht_jet_threshold = settings_i[list_tag_i.bank].ht_jet_threshold;
  assign ht_eta_min = settings_i[list_tag_i.bank].ht_eta_min;
  assign ht_eta_max = settings_i[list_tag_i.bank].ht_eta_max;

  always_comb begin
    for (int k = 0; k < N_JETS; k++) begin
      take[k] = list_i[k].valid && (list_i[k].et >= ht_jet_threshold)
          && (list_i[k].row >= ht_eta_min) && (list_i[k].row <= ht_eta_max);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < N_JETS; k++) begin
      et1_q[k]  <= take[k] ? list_i[k].et : '0;
      phi1_q[k] <= list_i[k].valid ? list_i[k].phi : '0;
    end
  end

  // TABLES
  // The products use 2^16 - C and 2^16 - S, which are positive. With HT the
  // sum of the selected ET, MHT_X = floor(sum(ET * (2^16 - C)) / 2^16) - HT,
  // and likewise MHT_Y, so the products and their sum are unsigned. Both
  // tables are read from their first quarter (18 entries) by symmetry, which
  // a_tables_fold checks on the generated tables. A phi above 71 reads an
  // entry of zero.
  jet_et_t [N_JETS-1:0] et2_q;
  fold_t [N_JETS-1:0] cos_fold2_q;
  fold_t [N_JETS-1:0] sin_fold2_q;
  logic [N_JETS/2-1:0][HT2_W-1:0] ht2_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < N_JETS; k++) begin
      et2_q[k] <= et1_q[k];
      cos_fold2_q[k] <= fold(phi1_q[k]);
      sin_fold2_q[k] <= sine_fold(phi1_q[k]);
    end
    for (int k = 0; k < N_JETS / 2; k++) begin
      ht2_q[k] <= HT2_W'(et1_q[2*k]) + HT2_W'(et1_q[2*k+1]);
    end
  end

  jet_et_t [N_JETS-1:0] et3_q;
  biased_t [N_JETS-1:0] cos3_q;
  biased_t [N_JETS-1:0] sin3_q;
  logic [N_JETS/4-1:0][HT3_W-1:0] ht3_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < N_JETS; k++) begin
      et3_q[k]  <= et2_q[k];
      cos3_q[k] <= biased(cos_fold2_q[k]);
      sin3_q[k] <= biased(sin_fold2_q[k]);
    end
    for (int k = 0; k < N_JETS / 4; k++) begin
      ht3_q[k] <= HT3_W'(ht2_q[2*k]) + HT3_W'(ht2_q[2*k+1]);
    end
  end

  // PRODUCTS AND ADDER TREE
  // Every product is reduced to a sum and a carry row, and the 24 rows of
  // each axis to one sum and one carry row, all without carry propagation.
  logic [N_PRODUCT_ROWS-1:0][PROD_W-1:0] x_products;
  logic [N_PRODUCT_ROWS-1:0][PROD_W-1:0] y_products;
  sum_t [N_PRODUCT_ROWS-1:0] x_terms;
  sum_t [N_PRODUCT_ROWS-1:0] y_terms;
  logic [1:0][SUM_W-1:0] x_rows;
  logic [1:0][SUM_W-1:0] y_rows;
  logic [1:0][SUM_W-1:0] x_rows4_q;
  logic [1:0][SUM_W-1:0] y_rows4_q;
  logic [HT_W-1:0] ht4_q;

  for (genvar k = 0; k < N_JETS; k++) begin : g_product
    prod_t [JET_ET_W-1:0] x_partial;
    prod_t [JET_ET_W-1:0] y_partial;

    always_comb begin
      for (int i = 0; i < JET_ET_W; i++) begin
        x_partial[i] = et3_q[k][i] ? prod_t'(cos3_q[k]) << i : '0;
        y_partial[i] = et3_q[k][i] ? prod_t'(sin3_q[k]) << i : '0;
      end
    end

    vy_csa_tree #(
        .ROWS (JET_ET_W),
        .WIDTH(PROD_W)
    ) u_x_tree (
        .rows_i (x_partial),
        .sum_o  (x_products[2*k]),
        .carry_o(x_products[2*k+1])
    );

    vy_csa_tree #(
        .ROWS (JET_ET_W),
        .WIDTH(PROD_W)
    ) u_y_tree (
        .rows_i (y_partial),
        .sum_o  (y_products[2*k]),
        .carry_o(y_products[2*k+1])
    );
  end

  always_comb begin
    for (int r = 0; r < N_PRODUCT_ROWS; r++) begin
      x_terms[r] = sum_t'(x_products[r]);
      y_terms[r] = sum_t'(y_products[r]);
    end
  end

  vy_csa_tree #(
      .ROWS (N_PRODUCT_ROWS),
      .WIDTH(SUM_W)
  ) u_x_sum_tree (
      .rows_i (x_terms),
      .sum_o  (x_rows[0]),
      .carry_o(x_rows[1])
  );

  vy_csa_tree #(
      .ROWS (N_PRODUCT_ROWS),
      .WIDTH(SUM_W)
  ) u_y_sum_tree (
      .rows_i (y_terms),
      .sum_o  (y_rows[0]),
      .carry_o(y_rows[1])
  );

  always_ff @(posedge clk_i) begin
    x_rows4_q <= x_rows;
    y_rows4_q <= y_rows;
    ht4_q <= HT_W'(ht3_q[0]) + HT_W'(ht3_q[1]) + HT_W'(ht3_q[2]);
  end

  // LOW CARRY AND HT OFFSET
  // The low 16 bits only give their carry. Above them -HT, as ~HT plus one
  // in the free low bit of the carry row, joins the sum and carry rows.
  logic [TRIG_SHIFT:0] x_low;
  logic [TRIG_SHIFT:0] y_low;
  logic [1:0][MHT_W-1:0] x_high;
  logic [1:0][MHT_W-1:0] y_high;
  high_t x_sum5_q;
  high_t x_carry5_q;
  high_t y_sum5_q;
  high_t y_carry5_q;
  logic x_low_carry5_q;
  logic y_low_carry5_q;
  logic [HT_W-1:0] ht5_q;

  assign x_low = (TRIG_SHIFT + 1)'(x_rows4_q[0][TRIG_SHIFT-1:0]) +
      (TRIG_SHIFT + 1)'(x_rows4_q[1][TRIG_SHIFT-1:0]);
  assign y_low = (TRIG_SHIFT + 1)'(y_rows4_q[0][TRIG_SHIFT-1:0]) +
      (TRIG_SHIFT + 1)'(y_rows4_q[1][TRIG_SHIFT-1:0]);
  vy_csa_tree #(
      .ROWS (3),
      .WIDTH(MHT_W)
  ) u_x_high_tree (
      .rows_i ({~high_t'(ht4_q), x_rows4_q[1][TRIG_SHIFT+:MHT_W], x_rows4_q[0][TRIG_SHIFT+:MHT_W]}),
      .sum_o  (x_high[0]),
      .carry_o(x_high[1])
  );

  vy_csa_tree #(
      .ROWS (3),
      .WIDTH(MHT_W)
  ) u_y_high_tree (
      .rows_i ({~high_t'(ht4_q), y_rows4_q[1][TRIG_SHIFT+:MHT_W], y_rows4_q[0][TRIG_SHIFT+:MHT_W]}),
      .sum_o  (y_high[0]),
      .carry_o(y_high[1])
  );

  always_ff @(posedge clk_i) begin
    x_sum5_q <= x_high[0];
    x_carry5_q <= {x_high[1][MHT_W-1:1], 1'b1};
    y_sum5_q <= y_high[0];
    y_carry5_q <= {y_high[1][MHT_W-1:1], 1'b1};
    x_low_carry5_q <= x_low[TRIG_SHIFT];
    y_low_carry5_q <= y_low[TRIG_SHIFT];
    ht5_q <= ht4_q;
  end

  // MHT X AND Y
  // The result fits in 21 bits, so the sum of the rows modulo 2^21 is exact.
  mht_t mht_x6_q;
  mht_t mht_y6_q;
  logic [HT_W-1:0] ht6_q;

  always_ff @(posedge clk_i) begin
    mht_x6_q <= x_sum5_q + x_carry5_q + MHT_W'(x_low_carry5_q);
    mht_y6_q <= y_sum5_q + y_carry5_q + MHT_W'(y_low_carry5_q);
    ht6_q <= ht5_q;
  end

  // MHT DIRECTION
  logic direction_valid;
  phi_t mht_phi10;

  vy_mht_direction #(
      .COMPONENT_W(MHT_W)
  ) u_direction (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(stage_q[MHT_STAGE].valid),
      .x_i    (mht_x6_q),
      .y_i    (mht_y6_q),
      .valid_o(direction_valid),
      .phi_o  (mht_phi10)
  );

  // JET COLUMNS
  // An empty entry already carries column 0 from the first stage.
  phi_t [ANGLE_STAGE:2][N_JETS-1:0] phi_q;

  always_ff @(posedge clk_i) begin
    phi_q[2] <= phi1_q;
    for (int s = 3; s <= ANGLE_STAGE; s++) begin
      phi_q[s] <= phi_q[s-1];
    end
  end

  function automatic dphi_t column_distance(input phi_t from, input phi_t to);
    phi_t difference;
    difference = (from > to) ? from - to : to - from;
    return (difference > PHI_W'(PHI_HALF)) ? DPHI_W'(PHI_W'(N_PHI) - difference)
                                           : DPHI_W'(difference);
  endfunction

  // SQUARES
  // Each square is two products by the low 11 and high 10 bits.
  logic signed [SQ_PP_LOW_W-1:0] x_sq_low7_q;
  logic signed [SQ_PP_HIGH_W-1:0] x_sq_high7_q;
  logic signed [SQ_PP_LOW_W-1:0] y_sq_low7_q;
  logic signed [SQ_PP_HIGH_W-1:0] y_sq_high7_q;
  mht_t mht_x7_q;
  mht_t mht_y7_q;
  logic [HT_W-1:0] ht7_q;

  always_ff @(posedge clk_i) begin
    x_sq_low7_q <= SQ_PP_LOW_W'(mht_x6_q) * SQ_PP_LOW_W'($signed({1'b0, mht_x6_q[SQ_LOW_W-1:0]}));
    x_sq_high7_q <= SQ_PP_HIGH_W'(mht_x6_q) * SQ_PP_HIGH_W'($signed(mht_x6_q[MHT_W-1:SQ_LOW_W]));
    y_sq_low7_q <= SQ_PP_LOW_W'(mht_y6_q) * SQ_PP_LOW_W'($signed({1'b0, mht_y6_q[SQ_LOW_W-1:0]}));
    y_sq_high7_q <= SQ_PP_HIGH_W'(mht_y6_q) * SQ_PP_HIGH_W'($signed(mht_y6_q[MHT_W-1:SQ_LOW_W]));
    mht_x7_q <= mht_x6_q;
    mht_y7_q <= mht_y6_q;
    ht7_q <= ht6_q;
  end

  logic [SQ_W-1:0] x_sq8_q;
  logic [SQ_W-1:0] y_sq8_q;
  mht_t mht_x8_q;
  mht_t mht_y8_q;
  logic [HT_W-1:0] ht8_q;

  always_ff @(posedge clk_i) begin
    x_sq8_q <= SQ_W'(x_sq_low7_q) + (SQ_W'(x_sq_high7_q) << SQ_LOW_W);
    y_sq8_q <= SQ_W'(y_sq_low7_q) + (SQ_W'(y_sq_high7_q) << SQ_LOW_W);
    mht_x8_q <= mht_x7_q;
    mht_y8_q <= mht_y7_q;
    ht8_q <= ht7_q;
  end

  // MHT2
  // The low half of the sum of squares and its carry first, the high half
  // in the next stage.
  logic [MHT2_LOW_W:0] mht2_low;
  logic [MHT2_LOW_W:0] mht2_low9_q;
  logic [SQ_W-MHT2_LOW_W-1:0] x_sq_high9_q;
  logic [SQ_W-MHT2_LOW_W-1:0] y_sq_high9_q;
  mht_t mht_x9_q;
  mht_t mht_y9_q;
  logic [HT_W-1:0] ht9_q;

  assign mht2_low = (MHT2_LOW_W + 1)'(x_sq8_q[MHT2_LOW_W-1:0]) +
      (MHT2_LOW_W + 1)'(y_sq8_q[MHT2_LOW_W-1:0]);

  always_ff @(posedge clk_i) begin
    mht2_low9_q <= mht2_low;
    x_sq_high9_q <= x_sq8_q[SQ_W-1:MHT2_LOW_W];
    y_sq_high9_q <= y_sq8_q[SQ_W-1:MHT2_LOW_W];
    mht_x9_q <= mht_x8_q;
    mht_y9_q <= mht_y8_q;
    ht9_q <= ht8_q;
  end

  // MHT2 AND HT THRESHOLDS
  logic [N_MHT_THR-1:0][MHT2_W-1:0] mht2_threshold;
  logic [N_HT_THR-1:0][HT_W-1:0] ht_threshold;
  logic [MHT2_W-1:0] mht2_10_q;
  mht_t mht_x10_q;
  mht_t mht_y10_q;
  logic [HT_W-1:0] ht10_q;
  logic [N_HT_THR-1:0] ht_pass10_q;

  assign ht_threshold   = settings_i[stage_q[N_STAGES-2].tag.bank].ht_threshold;
  assign mht2_threshold = settings_i[stage_q[N_STAGES-1].tag.bank].mht2_threshold;

  always_ff @(posedge clk_i) begin
    mht2_10_q[MHT2_LOW_W-1:0] <= mht2_low9_q[MHT2_LOW_W-1:0];
    mht2_10_q[MHT2_W-1:MHT2_LOW_W] <= (MHT2_W - MHT2_LOW_W)'(x_sq_high9_q) +
        (MHT2_W - MHT2_LOW_W)'(y_sq_high9_q) + (MHT2_W - MHT2_LOW_W)'(mht2_low9_q[MHT2_LOW_W]);
    mht_x10_q <= mht_x9_q;
    mht_y10_q <= mht_y9_q;
    ht10_q <= ht9_q;
    for (int n = 0; n < N_HT_THR; n++) begin
      ht_pass10_q[n] <= ht9_q >= ht_threshold[n];
    end
  end

  // OUTPUT
  sums_t sums_d;

  always_comb begin
    sums_d.ht = ht10_q;
    sums_d.mht_x = mht_x10_q;
    sums_d.mht_y = mht_y10_q;
    sums_d.mht2 = mht2_10_q;
    sums_d.ht_pass = ht_pass10_q;
    for (int n = 0; n < N_MHT_THR; n++) begin
      sums_d.mht_pass[n] = mht2_10_q >= mht2_threshold[n];
    end
    sums_d.mht_phi = mht_phi10;
    for (int k = 0; k < N_JETS; k++) begin
      sums_d.dphi_mht[k] = column_distance(phi_q[ANGLE_STAGE][k], mht_phi10);
    end
  end

  sums_t sums_q;
  event_tag_t sums_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_q <= '0;
      sums_tag_q <= '0;
    end else if (stage_q[N_STAGES-1].valid) begin
      sums_q <= sums_d;
      sums_tag_q <= stage_q[N_STAGES-1].tag;
    end
  end

  assign sums_valid_o = stage_q[N_STAGES].valid;
  assign sums_tag_o = sums_tag_q;
  assign sums_o = sums_q;

  // ASSERTIONS
  `VY_ASSERT_INIT(a_tables_fold, tables_fold())
  `VY_ASSERT(a_sums_latency, list_valid_i |-> ##LAT_PAIR sums_valid_o)
  // The checks reach back over the whole latency on purpose.
  /* verilator lint_off TICKCOUNT */
  `VY_ASSERT(a_sums_from_list, sums_valid_o |-> $past(list_valid_i, LAT_PAIR))
  `VY_ASSERT(a_tag_kept, sums_valid_o |-> sums_tag_o == $past(list_tag_i, LAT_PAIR))
  /* verilator lint_on TICKCOUNT */
  `VY_ASSERT(a_sums_stable, !sums_valid_o |-> $stable(sums_o) && $stable(sums_tag_o))
  `VY_ASSERT(a_direction_in_step, direction_valid == stage_q[ANGLE_STAGE].valid)
  `VY_ASSERT(a_mht_phi_range, sums_valid_o |-> sums_o.mht_phi < PHI_W'(N_PHI))
  `VY_ASSERT(a_zero_vector_column,
             sums_valid_o && sums_o.mht_x == '0 && sums_o.mht_y == '0 |-> sums_o.mht_phi == '0)
  `VY_ASSERT(a_direction_known, sums_valid_o |-> !$isunknown({sums_o.mht_phi, sums_o.dphi_mht}))
  for (genvar k = 0; k < N_JETS; k++) begin : g_angle_check
    `VY_ASSERT(a_list_phi_range, list_valid_i && list_i[k].valid |-> list_i[k].phi < PHI_W'(N_PHI))
    `VY_ASSERT(a_dphi_range, sums_valid_o |-> sums_o.dphi_mht[k] <= DPHI_W'(DPHI_MAX))
  end
`ifdef VY_ASSERTIONS_ON
  logic [MHT2_W-1:0] mht2_check;

  assign mht2_check = MHT2_W'(sums_o.mht_x * sums_o.mht_x) + MHT2_W'(sums_o.mht_y * sums_o.mht_y);

  `VY_ASSERT(a_mht2_of_parts, sums_valid_o |-> sums_o.mht2 == mht2_check)

  sum_t x_total;
  sum_t y_total;

  assign x_total = x_rows4_q[0] + x_rows4_q[1];
  assign y_total = y_rows4_q[0] + y_rows4_q[1];

  logic [N_JETS-1:0][PROD_W-1:0] x_product_check;
  logic [N_JETS-1:0][PROD_W-1:0] y_product_check;
  sum_t x_products_total;
  sum_t y_products_total;

  always_comb begin
    x_products_total = '0;
    y_products_total = '0;
    for (int k = 0; k < N_JETS; k++) begin
      x_product_check[k] = x_products[2*k] + x_products[2*k+1];
      y_product_check[k] = y_products[2*k] + y_products[2*k+1];
      x_products_total   = x_products_total + sum_t'(x_product_check[k]);
      y_products_total   = y_products_total + sum_t'(y_product_check[k]);
    end
  end

  for (genvar k = 0; k < N_JETS; k++) begin : g_product_check
    `VY_ASSERT(a_product_rows,
               x_product_check[k] == prod_t'(et3_q[k]) * prod_t'(cos3_q[k]) &&
               y_product_check[k] == prod_t'(et3_q[k]) * prod_t'(sin3_q[k]))
  end

  `VY_ASSERT(a_sum_rows, x_total == $past(x_products_total) && y_total == $past(y_products_total))
  `VY_ASSERT(a_mht_split, stage_q[6].valid |-> mht_x6_q == $past
                          (MHT_W'(x_total >> TRIG_SHIFT) - MHT_W'(ht4_q), 2) && mht_y6_q == $past
                          (MHT_W'(y_total >> TRIG_SHIFT) - MHT_W'(ht4_q), 2))
`endif
  `VY_ASSERT_KNOWN(a_list_valid_known, list_valid_i)

endmodule
