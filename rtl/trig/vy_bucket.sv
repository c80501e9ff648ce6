// Byte-based leaky bucket of one trigger item or of the readout.
`include "vy_assert.svh"

module vy_bucket
  import vy_pkg::*;
#(
    parameter int unsigned LEVEL_BITS  = LEVEL_W,
    parameter int unsigned DEPTH_BITS  = DEPTH_W,
    parameter int unsigned CREDIT_BITS = CREDIT_W,
    parameter int unsigned COST_BITS   = COST_W
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   tick_i,
    input logic [CREDIT_BITS-1:0] credit_i,
    input logic [ DEPTH_BITS-1:0] depth_i,
    input logic [  COST_BITS-1:0] cost_i,
    input logic                   charge_i,

    output logic enough_o
);

  logic [LEVEL_BITS-1:0] level_q;
  logic [LEVEL_BITS-1:0] cost;

  assign cost = LEVEL_BITS'(cost_i);

  // TICK
  logic [  LEVEL_BITS:0] filled;
  logic [LEVEL_BITS-1:0] ticked;

  assign filled = {1'b0, level_q} + (LEVEL_BITS + 1)'(credit_i);
  assign ticked = (filled > (LEVEL_BITS + 1)'(depth_i)) ? LEVEL_BITS'(depth_i)
                                                        : filled[LEVEL_BITS-1:0];

  // CHARGE
  logic [LEVEL_BITS-1:0] drained;

  assign drained = level_q - cost;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (tick_i) begin
      level_q <= ticked;
    end else if (charge_i) begin
      level_q <= drained;
    end
  end

  // ENOUGH
  assign enough_o = level_q >= cost;

  // ASSERTIONS
`ifdef VY_ASSERTIONS_ON
  // Bytes charged in the last CHECK_TICKS events, for the rate bound. The
  // bound holds only while credit and depth stay the same, so it is checked
  // only after that many ticks without a change.
  localparam int unsigned CHECK_TICKS = 8;
  localparam int unsigned CHECK_COUNT_W = $clog2(CHECK_TICKS + 1);
  localparam int unsigned SUM_BITS = LEVEL_BITS + $clog2(CHECK_TICKS) + 1;

  typedef logic [SUM_BITS-1:0] sum_t;

  sum_t [  CHECK_TICKS-1:0] charged_q;
  logic [CHECK_COUNT_W-1:0] steady_ticks_q;
  logic [  CREDIT_BITS-1:0] seen_credit_q;
  logic [   DEPTH_BITS-1:0] seen_depth_q;
  sum_t                     window_sum;
  sum_t                     window_bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charged_q      <= '0;
      steady_ticks_q <= '0;
      seen_credit_q  <= '0;
      seen_depth_q   <= '0;
    end else if (tick_i) begin
      charged_q     <= {charged_q[CHECK_TICKS-2:0], sum_t'(0)};
      seen_credit_q <= credit_i;
      seen_depth_q  <= depth_i;
      if ((credit_i != seen_credit_q) || (depth_i != seen_depth_q)) begin
        steady_ticks_q <= CHECK_COUNT_W'(1);
      end else if (steady_ticks_q != CHECK_COUNT_W'(CHECK_TICKS)) begin
        steady_ticks_q <= steady_ticks_q + CHECK_COUNT_W'(1);
      end
    end else if (charge_i) begin
      charged_q[0] <= charged_q[0] + sum_t'(cost_i);
    end
  end

  always_comb begin
    window_sum = '0;
    for (int k = 0; k < CHECK_TICKS; k++) begin
      window_sum = window_sum + charged_q[k];
    end
  end

  assign window_bound = sum_t'(seen_credit_q) * sum_t'(CHECK_TICKS) + sum_t'(seen_depth_q);

  `VY_ASSERT(a_rate_bound,
             steady_ticks_q == CHECK_COUNT_W'(CHECK_TICKS) |-> window_sum <= window_bound)
`endif

  `VY_ASSERT_INIT(a_widths, DEPTH_BITS <= LEVEL_BITS && COST_BITS <= LEVEL_BITS)
  `VY_ASSERT(a_tick_apart_from_charge, !(tick_i && charge_i))
  `VY_ASSERT(a_charge_covered, charge_i |-> level_q >= LEVEL_BITS'(cost_i))
  `VY_ASSERT(a_level_after_tick, tick_i |=> level_q <= LEVEL_BITS'(depth_i))
  `VY_ASSERT(a_level_after_charge, charge_i |=> level_q <= LEVEL_BITS'(depth_i))

endmodule
