// Proof harness: the shared saturating add at the widths the counters use.
module vy_sat_add_formal (
    input logic [31:0] count_i,
    input logic [12:0] amount_i
);

  // Widths, amount width, low part and step of each counter kind, shipped
  // first and then as the counter harness builds them.
  localparam int unsigned N_CASES = 6;
  localparam int unsigned CASE_WIDTH[N_CASES] = '{16, 32, 32, 4, 6, 6};
  localparam int unsigned CASE_AMOUNT_W[N_CASES] = '{1, 1, 13, 1, 1, 13};
  localparam int unsigned CASE_LOW_W[N_CASES] = '{8, 8, 16, 2, 2, 3};
  localparam int unsigned CASE_STEP_W[N_CASES] = '{8, 8, 8, 2, 2, 2};

  for (genvar c = 0; c < N_CASES; c++) begin : g_case
    localparam int unsigned WIDTH = CASE_WIDTH[c];
    localparam int unsigned AMOUNT_W = CASE_AMOUNT_W[c];
    localparam logic [33:0] LIMIT = (34'(1) << WIDTH) - 34'(1);

    logic [WIDTH-1:0] count;
    logic [AMOUNT_W-1:0] amount;
    logic [WIDTH-1:0] result;
    logic [33:0] sum;
    logic [WIDTH-1:0] expected;

    assign count  = count_i[WIDTH-1:0];
    assign amount = amount_i[AMOUNT_W-1:0];

    vy_sat_add #(
        .WIDTH   (WIDTH),
        .AMOUNT_W(AMOUNT_W),
        .LOW_W   (CASE_LOW_W[c]),
        .STEP_W  (CASE_STEP_W[c])
    ) u_add (
        .count_i (count),
        .amount_i(amount),
        .count_o (result)
    );

    // PLAIN SATURATING REFERENCE
    assign sum = 34'(count) + 34'(amount);
    assign expected = (sum > LIMIT) ? '1 : sum[WIDTH-1:0];

    always_comb begin
      a_sum : assert (result == expected);
      c_saturate : cover (sum > LIMIT);
      c_carry_out_of_low :
      cover (sum <= LIMIT && result[WIDTH-1:CASE_LOW_W[c]] != count[WIDTH-1:CASE_LOW_W[c]]);
    end
  end

endmodule
