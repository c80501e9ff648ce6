// Threshold counts of every lane and the capped ET sum of the good lanes.
`include "vy_assert.svh"

// Input protocol: the rows of an event arrive in ascending order from row 0,
// at most one per clock and each once, and row 0 clears the counts. start_i
// comes in a clock after the last counted row of the event, with good_i and
// cap_i (cap_i below THRESHOLDS), and the counts are read only in that clock,
// so row 0 of the next event may follow from the clock after start_i. The
// first start_i after reset must follow a row 0. sum_o is valid with
// sum_valid_o, SUM_LATENCY = 4 clocks after start_i, and holds until the next
// sum_valid_o.
module vy_rho_sum
  import vy_pkg::*;
#(
    parameter int unsigned LANES = N_LANES,
    parameter int unsigned LANE_TOWERS = TOWERS_PER_LANE,
    parameter int unsigned ROW_FIRST = ROW_CENTRAL_FIRST,  // counted rows
    parameter int unsigned ROW_LAST = ROW_CENTRAL_LAST,
    parameter int unsigned THRESHOLDS = RHO_THRESHOLDS,  // c_1 to c_THRESHOLDS
    parameter int unsigned COUNT_W = RHO_COUNT_W,
    parameter int unsigned SUM_W = RHO_SUM_W
) (
    input  logic                                                           clk_i,
    // The assertion macros sample the reset in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                           row_valid_i,
    input  row_t                                                           row_i,
    input  logic [             LANES-1:0][LANE_TOWERS-1:0][TOWER_ET_W-1:0] et_i,
    input  logic                                                           start_i,
    input  logic [             LANES-1:0]                                  good_i,
    input  logic [$clog2(THRESHOLDS)-1:0]                                  cap_i,
    output logic                                                           sum_valid_o,
    output logic [             SUM_W-1:0]                                  sum_o
);

  localparam int unsigned SUM_LATENCY = 4;
  localparam int unsigned CAP_W = $clog2(THRESHOLDS);
  localparam int unsigned LANE_MAX = LANE_TOWERS * (ROW_LAST - ROW_FIRST + 1);
  localparam int unsigned TOTAL_MAX = LANES * LANE_MAX;
  localparam int unsigned TOTAL_W = $clog2(TOTAL_MAX + 1);
  localparam int unsigned SUM_MAX = (THRESHOLDS - 1) * TOTAL_MAX;
  localparam int unsigned STEP_W = $clog2(LANE_TOWERS + 1);
  // The carry-save tree takes at least three rows, so short sums get zero rows.
  localparam int unsigned LANE_ROWS = (LANES < 3) ? 3 : LANES;
  localparam int unsigned PREFIX_ROWS = (THRESHOLDS - 1 < 3) ? 3 : THRESHOLDS - 1;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [TOTAL_W-1:0] total_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [CAP_W-1:0] cap_t;

  // LANE COUNTS
  // Counts are data and carry no reset. open_q marks that a row 0 has come
  // since reset, and only the assertions read it.
  logic counted;
  logic count_load;
  logic [LANES-1:0][THRESHOLDS-1:0][STEP_W-1:0] step;
  count_t [LANES-1:0][THRESHOLDS-1:0] count_d;
  count_t [LANES-1:0][THRESHOLDS-1:0] count_q;
  logic open_q;
  row_t row_last_q;

  assign counted = int'(row_i) >= int'(ROW_FIRST) && int'(row_i) <= int'(ROW_LAST);
  assign count_load = row_valid_i && (counted || row_i == '0);

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int t = 0; t < THRESHOLDS; t++) begin
        step[l][t] = '0;
        for (int k = 0; k < LANE_TOWERS; k++) begin
          step[l][t] = step[l][t] + STEP_W'(et_i[l][k] >= TOWER_ET_W'(t + 1));
        end
        count_d[l][t] = (row_i == '0) ? '0 : count_q[l][t];
        if (counted) begin
          count_d[l][t] = count_d[l][t] + COUNT_W'(step[l][t]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (count_load) begin
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      row_last_q <= '0;
    end else if (row_valid_i) begin
      open_q <= open_q || row_i == '0;
      row_last_q <= row_i;
    end
  end

  // STAGE 1: GOOD LANES IN CARRY-SAVE FORM
  logic s1_valid_q;
  cap_t s1_cap_q;
  total_t [THRESHOLDS-1:0] s1_sum_q;
  total_t [THRESHOLDS-1:0] s1_carry_q;

  for (genvar t = 0; t < THRESHOLDS; t++) begin : g_threshold
    total_t [LANE_ROWS-1:0] lane_count;
    total_t tree_sum;
    total_t tree_carry;

    always_comb begin
      lane_count = '0;
      for (int l = 0; l < LANES; l++) begin
        lane_count[l] = good_i[l] ? TOTAL_W'(count_q[l][t]) : '0;
      end
    end

    vy_csa_tree #(
        .ROWS (LANE_ROWS),
        .WIDTH(TOTAL_W)
    ) u_lanes (
        .rows_i (lane_count),
        .sum_o  (tree_sum),
        .carry_o(tree_carry)
    );

    always_ff @(posedge clk_i) begin
      if (start_i) begin
        s1_sum_q[t]   <= tree_sum;
        s1_carry_q[t] <= tree_carry;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      s1_cap_q <= cap_i;
    end
  end

  // STAGE 2: THRESHOLD TOTALS C_t
  logic s2_valid_q;
  cap_t s2_cap_q;
  total_t [THRESHOLDS-1:0] s2_total_q;

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_cap_q <= s1_cap_q;
      for (int t = 0; t < THRESHOLDS; t++) begin
        s2_total_q[t] <= s1_sum_q[t] + s1_carry_q[t];
      end
    end
  end

  // STAGE 3: TOTALS UP TO THE CAP AND THE PART ABOVE IT
  // Entry t of the totals holds C_(t+1), so the entry at the cap is C_(cap+1).
  logic s3_valid_q;
  sum_t [PREFIX_ROWS-1:0] prefix_row;
  sum_t prefix_sum;
  sum_t prefix_carry;
  total_t above_count;
  sum_t s3_prefix_q;
  sum_t s3_above_q;

  always_comb begin
    prefix_row = '0;
    for (int t = 0; t < THRESHOLDS - 1; t++) begin
      if (t < int'(s2_cap_q)) begin
        prefix_row[t] = SUM_W'(s2_total_q[t]);
      end
    end
  end

  vy_csa_tree #(
      .ROWS (PREFIX_ROWS),
      .WIDTH(SUM_W)
  ) u_prefix (
      .rows_i (prefix_row),
      .sum_o  (prefix_sum),
      .carry_o(prefix_carry)
  );

  assign above_count = s2_total_q[s2_cap_q];

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_prefix_q <= prefix_sum + prefix_carry;
      s3_above_q  <= SUM_W'(above_count) * SUM_W'(s2_cap_q);
    end
  end

  // STAGE 4: RHO_SUM
  logic s4_valid_q;
  sum_t s4_sum_q;

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_sum_q <= s3_prefix_q - s3_above_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= start_i;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
    end
  end

  assign sum_valid_o = s4_valid_q;
  assign sum_o = s4_sum_q;

  // ASSERTIONS
  logic count_over;
  logic count_order;

  always_comb begin
    count_over  = 1'b0;
    count_order = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      for (int t = 0; t < THRESHOLDS; t++) begin
        count_over = count_over || 32'(count_q[l][t]) > LANE_MAX;
        if (t > 0) begin
          count_order = count_order && count_q[l][t] <= count_q[l][t-1];
        end
      end
    end
  end

  `VY_ASSERT_INIT(a_thresholds_fill_cap, THRESHOLDS >= 2 && THRESHOLDS <= (1 << CAP_W))
  `VY_ASSERT_INIT(a_rows_counted, ROW_FIRST <= ROW_LAST && ROW_LAST < (1 << ROW_W))
  `VY_ASSERT_INIT(a_lane_count_fits, LANE_MAX < (1 << COUNT_W))
  `VY_ASSERT_INIT(a_sum_fits, SUM_MAX < (1 << SUM_W) && TOTAL_W <= SUM_W)
  `VY_ASSERT_INIT(a_thresholds_in_et, THRESHOLDS < (1 << TOWER_ET_W))

  `VY_ASSERT(a_rows_ascending, row_valid_i && row_i != '0 |-> open_q && row_i > row_last_q)
  `VY_ASSERT(a_start_after_row0, start_i |-> open_q)
  `VY_ASSERT(a_cap_in_range, start_i |-> 32'(cap_i) < THRESHOLDS)
  `VY_ASSERT(a_count_bound, open_q |-> !count_over)
  `VY_ASSERT(a_count_order, open_q |-> count_order)
  `VY_ASSERT(a_prefix_covers_above, s3_valid_q |-> s3_prefix_q >= s3_above_q)
  `VY_ASSERT(a_sum_bound, sum_valid_o |-> 32'(sum_o) <= SUM_MAX)
  `VY_ASSERT(a_sum_latency, start_i |-> ##SUM_LATENCY sum_valid_o)
  `VY_ASSERT(a_sum_after_start, sum_valid_o |-> $past(start_i, SUM_LATENCY))
  `VY_ASSERT_KNOWN(a_valid_known, sum_valid_o)
  `VY_COVER(c_cap_top, start_i && 32'(cap_i) == THRESHOLDS - 1)
  `VY_COVER(c_cap_zero, start_i && cap_i == '0)
  `VY_COVER(c_no_good_lane, start_i && good_i == '0)
  `VY_COVER(c_lane_full, open_q && count_q[0][THRESHOLDS-1] == COUNT_W'(LANE_MAX))

endmodule
