// Saturating add of a small amount to a counter, with the carry taken in steps.
`include "vy_assert.svh"

module vy_sat_add #(
    parameter int unsigned WIDTH    = 32,
    parameter int unsigned AMOUNT_W = 1,
    parameter int unsigned LOW_W    = 8,  // bits that take the amount
    parameter int unsigned STEP_W   = 8   // carry chunk above them
) (
    input  logic [   WIDTH-1:0] count_i,
    input  logic [AMOUNT_W-1:0] amount_i,
    output logic [   WIDTH-1:0] count_o
);

  // The amount is added to the low bits, and the bits above take that carry
  // in chunks of STEP_W, each enabled by the AND of the chunks below it. An
  // area-driven build otherwise turns the carry into one ripple chain as long
  // as the counter, which misses the clock at 32 bits. A counter no wider
  // than its low part, or an amount wider than that part, takes one add.
  localparam bit SPLIT = (LOW_W < WIDTH) && (AMOUNT_W <= LOW_W);

  if (SPLIT) begin : g_split
    localparam int unsigned HIGH_W = WIDTH - LOW_W;
    localparam int unsigned STEPS = (HIGH_W + STEP_W - 1) / STEP_W;
    localparam int unsigned WIDE_W = STEPS * STEP_W;

    logic [LOW_W:0] low;
    logic [WIDE_W-1:0] wide;
    // Bits of the last chunk past the counter are padding.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WIDE_W-1:0] next;
    /* verilator lint_on UNUSEDSIGNAL */
    logic overflow;

    assign low  = {1'b0, count_i[LOW_W-1:0]} + (LOW_W + 1)'(amount_i);
    assign wide = WIDE_W'(count_i[WIDTH-1:LOW_W]);

    always_comb begin
      logic carry;
      carry = low[LOW_W];
      for (int b = 0; b < STEPS; b++) begin
        next[STEP_W*b+:STEP_W] = wide[STEP_W*b+:STEP_W] + STEP_W'(carry);
        carry = carry & (&wide[STEP_W*b+:STEP_W]);
      end
    end

    assign overflow = low[LOW_W] && (&count_i[WIDTH-1:LOW_W]);
    assign count_o  = overflow ? '1 : {next[HIGH_W-1:0], low[LOW_W-1:0]};

  end else begin : g_whole
    localparam int unsigned SUM_W = ((WIDTH > AMOUNT_W) ? WIDTH : AMOUNT_W) + 1;

    logic [SUM_W-1:0] sum;

    assign sum = SUM_W'(count_i) + SUM_W'(amount_i);
    assign count_o = (sum >> WIDTH) != '0 ? '1 : sum[WIDTH-1:0];
  end

  // ASSERTIONS
  `VY_ASSERT_INIT(a_low_in_counter, LOW_W >= 1 && STEP_W >= 1)

endmodule
