// Tower column of the MHT direction, four clocks after its components.
`include "vy_assert.svh"

module vy_mht_direction
  import vy_pkg::*;
  import vy_trig_tables_pkg::*;
#(
    parameter int unsigned COMPONENT_W = MHT_W
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                          valid_i,
    input logic signed [COMPONENT_W-1:0] x_i,
    input logic signed [COMPONENT_W-1:0] y_i,

    output logic valid_o,
    output phi_t phi_o
);

  localparam int unsigned LATENCY = 4;
  localparam int unsigned TAN_SHIFT = MHT_TAN_W;  // tangents are below 1.0
  localparam int unsigned PRODUCT_W = COMPONENT_W + MHT_TAN_W;
  localparam int unsigned COUNT_W = $clog2(N_MHT_TAN + 1);
  localparam int unsigned QUADRANT_COLUMNS = N_PHI / 4;  // 18
  localparam int unsigned OCTANT_COLUMNS = N_PHI / 8;  // 9
  localparam int unsigned QUADRANT_W = 2;

  // A folded component lies in 0 to 2^(COMPONENT_W-1), so it is unsigned.
  typedef logic [COMPONENT_W-1:0] magnitude_t;
  typedef logic [PRODUCT_W-1:0] product_t;
  typedef logic [QUADRANT_W-1:0] quadrant_t;

  localparam magnitude_t MAGNITUDE_MAX = magnitude_t'(1) << (COMPONENT_W - 1);

  // VALID PIPE
  logic [LATENCY:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-1:1], valid_i};
    end
  end

  assign valid_o = valid_q[LATENCY];

  // STAGE 1: QUADRANT FOLD AND OCTANT CHOICE
  // The octant is chosen from the unfolded components, so that the compare
  // runs beside the negations rather than after them.
  logic                        x_negative;
  logic                        y_negative;
  logic                        x_zero;
  logic                        y_zero;
  magnitude_t                  x_negated;
  magnitude_t                  y_negated;
  logic signed [COMPONENT_W:0] sum;
  quadrant_t                   quadrant;
  magnitude_t                  fold_x;
  magnitude_t                  fold_y;
  logic                        below;

  assign x_negative = x_i[COMPONENT_W-1];
  assign y_negative = y_i[COMPONENT_W-1];
  assign x_zero = x_i == '0;
  assign y_zero = y_i == '0;
  assign x_negated = '0 - magnitude_t'(x_i);
  assign y_negated = '0 - magnitude_t'(y_i);
  assign sum = (COMPONENT_W + 1)'(x_i) + (COMPONENT_W + 1)'(y_i);

  // The zero vector falls to the last arm, and its column is forced later.
  always_comb begin
    if (!x_negative && !x_zero && !y_negative) begin
      quadrant = QUADRANT_W'(0);
      fold_x   = magnitude_t'(x_i);
      fold_y   = magnitude_t'(y_i);
      below    = y_i < x_i;
    end else if (!y_negative && !y_zero) begin
      quadrant = QUADRANT_W'(1);
      fold_x   = magnitude_t'(y_i);
      fold_y   = x_negated;
      below    = sum > 0;
    end else if (x_negative) begin
      quadrant = QUADRANT_W'(2);
      fold_x   = x_negated;
      fold_y   = y_negated;
      below    = x_i < y_i;
    end else begin
      quadrant = QUADRANT_W'(3);
      fold_x   = y_negated;
      fold_y   = magnitude_t'(x_i);
      below    = sum < 0;
    end
  end

  // Below the diagonal y is tested against x * tan, on and above it x against
  // y * tan, so both sides multiply the larger component by the tangents.
  logic       zero1_q;
  logic       below1_q;
  quadrant_t  quadrant1_q;
  magnitude_t major1_q;
  magnitude_t minor1_q;

  always_ff @(posedge clk_i) begin
    zero1_q     <= x_zero && y_zero;
    below1_q    <= below;
    quadrant1_q <= quadrant;
    major1_q    <= below ? fold_x : fold_y;
    minor1_q    <= below ? fold_y : fold_x;
  end

  // STAGE 2: TANGENT PRODUCTS AND THEIR LOW HALF
  // Each product is one shifted copy of the larger component per set bit of
  // its tangent, reduced to a sum and a carry row. The bits below 2^20 are
  // added here for their carry and to tell an exact multiple of 2^20.
  function automatic int unsigned set_bits(input mht_tan_t value);
    int unsigned count;
    count = 0;
    for (int b = 0; b < MHT_TAN_W; b++) begin
      count += int'(value[b]);
    end
    return count;
  endfunction

  function automatic int unsigned set_bit_position(input mht_tan_t value, input int unsigned index);
    int unsigned seen;
    int unsigned position;
    seen = 0;
    position = 0;
    for (int b = 0; b < MHT_TAN_W; b++) begin
      if (value[b]) begin
        if (seen == index) position = b;
        seen++;
      end
    end
    return position;
  endfunction

  logic                       zero2_q;
  logic                       below2_q;
  phi_t                       base2_q;
  magnitude_t                 minor2_q;
  magnitude_t [N_MHT_TAN-1:0] sum_high2_q;
  magnitude_t [N_MHT_TAN-1:0] carry_high2_q;
  logic       [N_MHT_TAN-1:0] low_carry2_q;
  logic       [N_MHT_TAN-1:0] exact2_q;

  for (genvar k = 0; k < N_MHT_TAN; k++) begin : g_tangent
    localparam int unsigned ROWS = set_bits(MHT_TAN[k]);

    product_t [   ROWS-1:0] rows;
    product_t               sum_row;
    product_t               carry_row;
    logic     [TAN_SHIFT:0] low;

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign rows[r] = product_t'(major1_q) << set_bit_position(MHT_TAN[k], r);
    end

    vy_csa_tree #(
        .ROWS (ROWS),
        .WIDTH(PRODUCT_W)
    ) u_tree (
        .rows_i (rows),
        .sum_o  (sum_row),
        .carry_o(carry_row)
    );

    assign low = (TAN_SHIFT + 1)'(sum_row[TAN_SHIFT-1:0]) + (TAN_SHIFT + 1)'(carry_row[TAN_SHIFT-1:0]);

    always_ff @(posedge clk_i) begin
      sum_high2_q[k]   <= sum_row[PRODUCT_W-1:TAN_SHIFT];
      carry_high2_q[k] <= carry_row[PRODUCT_W-1:TAN_SHIFT];
      low_carry2_q[k]  <= low[TAN_SHIFT];
      exact2_q[k]      <= low[TAN_SHIFT-1:0] == '0;
    end
  end

  always_ff @(posedge clk_i) begin
    zero2_q <= zero1_q;
    below2_q <= below1_q;
    base2_q  <= PHI_W'(QUADRANT_COLUMNS) * PHI_W'(quadrant1_q) +
        (below1_q ? PHI_W'(0) : PHI_W'(OCTANT_COLUMNS));
    minor2_q <= minor1_q;
  end

  // STAGE 3: HIGH HALF
  // The product is below 2^(COMPONENT_W + 19), so its bits from 2^20 up fit
  // a magnitude and the sum modulo 2^COMPONENT_W is exact.
  logic                       zero3_q;
  logic                       below3_q;
  phi_t                       base3_q;
  magnitude_t                 minor3_q;
  magnitude_t [N_MHT_TAN-1:0] high3_q;
  logic       [N_MHT_TAN-1:0] exact3_q;

  always_ff @(posedge clk_i) begin
    zero3_q  <= zero2_q;
    below3_q <= below2_q;
    base3_q  <= base2_q;
    minor3_q <= minor2_q;
    exact3_q <= exact2_q;
    for (int k = 0; k < N_MHT_TAN; k++) begin
      high3_q[k] <= sum_high2_q[k] + carry_high2_q[k] + COMPONENT_W'(low_carry2_q[k]);
    end
  end

  // STAGE 4: COMPARES AND COLUMN
  // Below the diagonal a bin counts when minor * 2^20 >= major * tan, and on
  // or above it when minor * 2^20 <= major * tan.
  logic [N_MHT_TAN-1:0] counted;
  logic [  COUNT_W-1:0] count;
  phi_t                 phi;
  phi_t                 phi4_q;

  always_comb begin
    for (int k = 0; k < N_MHT_TAN; k++) begin
      if (below3_q) begin
        counted[k] = (minor3_q > high3_q[k]) || (minor3_q == high3_q[k] && exact3_q[k]);
      end else begin
        counted[k] = minor3_q <= high3_q[k];
      end
    end
  end

  vy_popcount #(
      .WIDTH  (N_MHT_TAN),
      .COUNT_W(COUNT_W)
  ) u_count (
      .bits_i (counted),
      .count_o(count)
  );

  assign phi = zero3_q ? '0 : base3_q + PHI_W'(count);

  always_ff @(posedge clk_i) begin
    phi4_q <= phi;
  end

  assign phi_o = phi4_q;

  // ASSERTIONS
  // The tangents rise, so the counted bins are the first ones below the
  // diagonal and the last ones above it.
  function automatic logic low_run(input logic [N_MHT_TAN-1:0] bits);
    return ((bits + N_MHT_TAN'(1)) & bits) == '0;
  endfunction

  function automatic logic tangents_rise();
    logic rise;
    rise = MHT_TAN[0] != '0;
    for (int k = 1; k < N_MHT_TAN; k++) begin
      rise = rise && (MHT_TAN[k] > MHT_TAN[k-1]);
    end
    return rise;
  endfunction

  `VY_ASSERT_INIT(a_tangents_rise, tangents_rise())
  `VY_ASSERT_INIT(a_columns_fit,
                  2 * OCTANT_COLUMNS == QUADRANT_COLUMNS && OCTANT_COLUMNS == N_MHT_TAN + 1)
  `VY_ASSERT(a_major_positive, valid_q[1] && !zero1_q |-> major1_q != '0)
  `VY_ASSERT(a_major_bounded, valid_q[1] |-> major1_q <= MAGNITUDE_MAX)
  `VY_ASSERT(a_octant_order, valid_q[1] |-> (below1_q ? minor1_q < major1_q : minor1_q <= major1_q))
`ifdef VY_ASSERTIONS_ON
  // The products of the larger component two clocks before, by multiply
  product_t [N_MHT_TAN-1:0] product_check;
  product_t [N_MHT_TAN-1:0] product_check2_q;
  product_t [N_MHT_TAN-1:0] product_check3_q;

  always_comb begin
    for (int k = 0; k < N_MHT_TAN; k++) begin
      product_check[k] = product_t'(major1_q) * product_t'(MHT_TAN[k]);
    end
  end

  always_ff @(posedge clk_i) begin
    product_check2_q <= product_check;
    product_check3_q <= product_check2_q;
  end

  for (genvar k = 0; k < N_MHT_TAN; k++) begin : g_product_check
    `VY_ASSERT(a_product_high,
               valid_q[3] |-> high3_q[k] == product_check3_q[k][PRODUCT_W-1:TAN_SHIFT])
    `VY_ASSERT(a_product_exact,
               valid_q[3] |-> exact3_q[k] == (product_check3_q[k][TAN_SHIFT-1:0] == '0))
  end
`endif
  `VY_ASSERT(a_counted_run, valid_q[3] |-> (below3_q ? low_run(counted) : low_run(~counted)))
  `VY_ASSERT(a_phi_range, valid_o |-> phi_o < PHI_W'(N_PHI))
  `VY_ASSERT(a_zero_vector, valid_i && x_i == '0 && y_i == '0 |-> ##LATENCY phi_o == '0)
  `VY_ASSERT(a_phi_known, valid_o |-> !$isunknown(phi_o))

endmodule
