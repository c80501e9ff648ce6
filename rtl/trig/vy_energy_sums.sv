// HT, missing HT and their threshold bits for the event jet list.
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

    // Only the sums fields of each bank are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input settings_t [1:0] settings_i,
    /* verilator lint_on UNUSEDSIGNAL */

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
  localparam int unsigned ET_HALF_W = JET_ET_W / 2;
  localparam int unsigned PP_W = ET_HALF_W + 1 + TRIG_COS_W;  // 8 x 18 signed
  localparam int unsigned PROD_W = JET_ET_W + TRIG_COS_W;  // 34
  localparam int unsigned SUM6_W = PROD_W + 1;
  localparam int unsigned SUM3_W = PROD_W + 2;
  localparam int unsigned SUM_W = PROD_W + 4;  // 12 terms
  localparam int unsigned TRIG_SHIFT = 16;  // tables hold 1.0 as 65,536
  localparam int unsigned SQ_LOW_W = 11;
  localparam int unsigned SQ_HIGH_W = MHT_W - SQ_LOW_W;
  localparam int unsigned SQ_PP_LOW_W = MHT_W + SQ_LOW_W;
  localparam int unsigned SQ_PP_HIGH_W = MHT_W + SQ_HIGH_W;
  localparam int unsigned SQ_W = MHT2_W - 1;
  localparam int unsigned HT2_W = JET_ET_W + 1;
  localparam int unsigned HT3_W = JET_ET_W + 2;

  typedef logic signed [TRIG_COS_W-1:0] trig_t;
  typedef logic signed [PP_W-1:0] pp_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM6_W-1:0] sum6_t;
  typedef logic signed [SUM3_W-1:0] sum3_t;
  typedef logic signed [MHT_W-1:0] mht_t;

  // EVENT PIPE
  logic [N_STAGES:1] valid_q;
  event_tag_t [N_STAGES:1] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[N_STAGES-1:1], list_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q <= {tag_q[N_STAGES-1:1], list_tag_i};
  end

  // JET SELECTION AND TABLES
  jet_et_t ht_jet_threshold;
  row_t ht_eta_min;
  row_t ht_eta_max;
  jet_et_t [N_JETS-1:0] et1_q;
  trig_t [N_JETS-1:0] cos1_q;
  trig_t [N_JETS-1:0] sin1_q;

  assign ht_jet_threshold = settings_i[list_tag_i.bank].ht_jet_threshold;
  assign ht_eta_min = settings_i[list_tag_i.bank].ht_eta_min;
  assign ht_eta_max = settings_i[list_tag_i.bank].ht_eta_max;

  logic  [N_JETS-1:0] take;
  trig_t [N_JETS-1:0] cos_d;
  trig_t [N_JETS-1:0] sin_d;

  // Table reads by compare, so a phi above 71 selects zero and never reads
  // past the table.
  always_comb begin
    for (int k = 0; k < N_JETS; k++) begin
      take[k] = list_i[k].valid && (list_i[k].et >= ht_jet_threshold)
          && (list_i[k].row >= ht_eta_min) && (list_i[k].row <= ht_eta_max);
      cos_d[k] = '0;
      sin_d[k] = '0;
      for (int p = 0; p < N_PHI; p++) begin
        if (list_i[k].phi == PHI_W'(p)) begin
          cos_d[k] = MHT_COS[p];
          sin_d[k] = MHT_SIN[p];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < N_JETS; k++) begin
      et1_q[k]  <= take[k] ? list_i[k].et : '0;
      cos1_q[k] <= cos_d[k];
      sin1_q[k] <= sin_d[k];
    end
  end

  // PARTIAL PRODUCTS
  // ET is split into two 8-bit halves, each a signed 9 x 18 product.
  pp_t [N_JETS-1:0] x_low2_q;
  pp_t [N_JETS-1:0] x_high2_q;
  pp_t [N_JETS-1:0] y_low2_q;
  pp_t [N_JETS-1:0] y_high2_q;
  logic [N_JETS/2-1:0][HT2_W-1:0] ht2_q;

  pp_t [N_JETS-1:0] et_low;
  pp_t [N_JETS-1:0] et_high;

  always_comb begin
    for (int k = 0; k < N_JETS; k++) begin
      et_low[k]  = pp_t'({1'b0, et1_q[k][ET_HALF_W-1:0]});
      et_high[k] = pp_t'({1'b0, et1_q[k][JET_ET_W-1:ET_HALF_W]});
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < N_JETS; k++) begin
      x_low2_q[k]  <= et_low[k] * pp_t'(cos1_q[k]);
      x_high2_q[k] <= et_high[k] * pp_t'(cos1_q[k]);
      y_low2_q[k]  <= et_low[k] * pp_t'(sin1_q[k]);
      y_high2_q[k] <= et_high[k] * pp_t'(sin1_q[k]);
    end
    for (int k = 0; k < N_JETS / 2; k++) begin
      ht2_q[k] <= HT2_W'(et1_q[2*k]) + HT2_W'(et1_q[2*k+1]);
    end
  end

  // PRODUCTS
  prod_t [N_JETS-1:0] x_prod3_q;
  prod_t [N_JETS-1:0] y_prod3_q;
  logic [N_JETS/4-1:0][HT3_W-1:0] ht3_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < N_JETS; k++) begin
      x_prod3_q[k] <= prod_t'(x_low2_q[k]) + (prod_t'(x_high2_q[k]) <<< ET_HALF_W);
      y_prod3_q[k] <= prod_t'(y_low2_q[k]) + (prod_t'(y_high2_q[k]) <<< ET_HALF_W);
    end
    for (int k = 0; k < N_JETS / 4; k++) begin
      ht3_q[k] <= HT3_W'(ht2_q[2*k]) + HT3_W'(ht2_q[2*k+1]);
    end
  end

  // ADDER TREE
  sum6_t [N_JETS/2-1:0] x_sum4_q;
  sum6_t [N_JETS/2-1:0] y_sum4_q;
  logic [HT_W-1:0] ht4_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < N_JETS / 2; k++) begin
      x_sum4_q[k] <= SUM6_W'(x_prod3_q[2*k]) + SUM6_W'(x_prod3_q[2*k+1]);
      y_sum4_q[k] <= SUM6_W'(y_prod3_q[2*k]) + SUM6_W'(y_prod3_q[2*k+1]);
    end
    ht4_q <= HT_W'(ht3_q[0]) + HT_W'(ht3_q[1]) + HT_W'(ht3_q[2]);
  end

  sum3_t [N_JETS/4-1:0] x_sum5_q;
  sum3_t [N_JETS/4-1:0] y_sum5_q;
  logic [HT_W-1:0] ht5_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < N_JETS / 4; k++) begin
      x_sum5_q[k] <= SUM3_W'(x_sum4_q[2*k]) + SUM3_W'(x_sum4_q[2*k+1]);
      y_sum5_q[k] <= SUM3_W'(y_sum4_q[2*k]) + SUM3_W'(y_sum4_q[2*k+1]);
    end
    ht5_q <= ht4_q;
  end

  logic signed [SUM_W-1:0] x_sum6_q;
  logic signed [SUM_W-1:0] y_sum6_q;
  logic [HT_W-1:0] ht6_q;

  always_ff @(posedge clk_i) begin
    x_sum6_q <= SUM_W'(x_sum5_q[0]) + SUM_W'(x_sum5_q[1]) + SUM_W'(x_sum5_q[2]);
    y_sum6_q <= SUM_W'(y_sum5_q[0]) + SUM_W'(y_sum5_q[1]) + SUM_W'(y_sum5_q[2]);
    ht6_q <= ht5_q;
  end

  // NEGATE AND SCALE
  // The arithmetic shift of the negated sum rounds toward minus infinity.
  logic signed [SUM_W-1:0] x_neg;
  logic signed [SUM_W-1:0] y_neg;
  mht_t mht_x7_q;
  mht_t mht_y7_q;
  logic [HT_W-1:0] ht7_q;

  assign x_neg = -x_sum6_q;
  assign y_neg = -y_sum6_q;

  always_ff @(posedge clk_i) begin
    mht_x7_q <= MHT_W'(x_neg >>> TRIG_SHIFT);
    mht_y7_q <= MHT_W'(y_neg >>> TRIG_SHIFT);
    ht7_q <= ht6_q;
  end

  // SQUARES
  // Each square is two products by the low 11 and high 10 bits.
  logic signed [SQ_PP_LOW_W-1:0] x_sq_low8_q;
  logic signed [SQ_PP_HIGH_W-1:0] x_sq_high8_q;
  logic signed [SQ_PP_LOW_W-1:0] y_sq_low8_q;
  logic signed [SQ_PP_HIGH_W-1:0] y_sq_high8_q;
  mht_t mht_x8_q;
  mht_t mht_y8_q;
  logic [HT_W-1:0] ht8_q;

  always_ff @(posedge clk_i) begin
    x_sq_low8_q <= SQ_PP_LOW_W'(mht_x7_q) * SQ_PP_LOW_W'($signed({1'b0, mht_x7_q[SQ_LOW_W-1:0]}));
    x_sq_high8_q <= SQ_PP_HIGH_W'(mht_x7_q) * SQ_PP_HIGH_W'($signed(mht_x7_q[MHT_W-1:SQ_LOW_W]));
    y_sq_low8_q <= SQ_PP_LOW_W'(mht_y7_q) * SQ_PP_LOW_W'($signed({1'b0, mht_y7_q[SQ_LOW_W-1:0]}));
    y_sq_high8_q <= SQ_PP_HIGH_W'(mht_y7_q) * SQ_PP_HIGH_W'($signed(mht_y7_q[MHT_W-1:SQ_LOW_W]));
    mht_x8_q <= mht_x7_q;
    mht_y8_q <= mht_y7_q;
    ht8_q <= ht7_q;
  end

  logic [SQ_W-1:0] x_sq9_q;
  logic [SQ_W-1:0] y_sq9_q;
  mht_t mht_x9_q;
  mht_t mht_y9_q;
  logic [HT_W-1:0] ht9_q;

  always_ff @(posedge clk_i) begin
    x_sq9_q <= SQ_W'(x_sq_low8_q) + (SQ_W'(x_sq_high8_q) << SQ_LOW_W);
    y_sq9_q <= SQ_W'(y_sq_low8_q) + (SQ_W'(y_sq_high8_q) << SQ_LOW_W);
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

  assign ht_threshold   = settings_i[tag_q[N_STAGES-2].bank].ht_threshold;
  assign mht2_threshold = settings_i[tag_q[N_STAGES-1].bank].mht2_threshold;

  always_ff @(posedge clk_i) begin
    mht2_10_q <= MHT2_W'(x_sq9_q) + MHT2_W'(y_sq9_q);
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
  end

  sums_t sums_q;
  event_tag_t sums_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_q <= '0;
      sums_tag_q <= '0;
    end else if (valid_q[N_STAGES-1]) begin
      sums_q <= sums_d;
      sums_tag_q <= tag_q[N_STAGES-1];
    end
  end

  assign sums_valid_o = valid_q[N_STAGES];
  assign sums_tag_o = sums_tag_q;
  assign sums_o = sums_q;

  // ASSERTIONS
  `VY_ASSERT(a_sums_latency, list_valid_i |-> ##LAT_PAIR sums_valid_o)
  // The checks reach back over the whole latency on purpose.
  /* verilator lint_off TICKCOUNT */
  `VY_ASSERT(a_sums_from_list, sums_valid_o |-> $past(list_valid_i, LAT_PAIR))
  `VY_ASSERT(a_tag_kept, sums_valid_o |-> sums_tag_o == $past(list_tag_i, LAT_PAIR))
  /* verilator lint_on TICKCOUNT */
  `VY_ASSERT(a_sums_stable, !sums_valid_o |-> $stable(sums_o) && $stable(sums_tag_o))
`ifdef VY_ASSERTIONS_ON
  logic [MHT2_W-1:0] mht2_check;

  assign mht2_check = MHT2_W'(sums_o.mht_x * sums_o.mht_x) + MHT2_W'(sums_o.mht_y * sums_o.mht_y);

  `VY_ASSERT(a_mht2_of_parts, sums_valid_o |-> sums_o.mht2 == mht2_check)
`endif
  `VY_ASSERT_KNOWN(a_list_valid_known, list_valid_i)

endmodule
