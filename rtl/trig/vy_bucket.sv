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

  logic [  LEVEL_BITS:0] filled;
  logic [LEVEL_BITS-1:0] level_q;

  assign filled = {1'b0, level_q} + (LEVEL_BITS + 1)'(credit_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (tick_i) begin
      level_q <= (filled > (LEVEL_BITS + 1)'(depth_i)) ? LEVEL_BITS'(depth_i)
                                                       : filled[LEVEL_BITS-1:0];
    end else if (charge_i) begin
      level_q <= level_q - LEVEL_BITS'(cost_i);
    end
  end

  assign enough_o = level_q >= LEVEL_BITS'(cost_i);

  // ASSERTIONS
  `VY_ASSERT_INIT(a_widths, DEPTH_BITS <= LEVEL_BITS && COST_BITS <= LEVEL_BITS)
  `VY_ASSERT(a_tick_apart_from_charge, !(tick_i && charge_i))
  `VY_ASSERT(a_charge_covered, charge_i |-> level_q >= LEVEL_BITS'(cost_i))
  `VY_ASSERT(a_level_after_tick, tick_i |=> level_q <= LEVEL_BITS'(depth_i))
  `VY_ASSERT(a_level_after_charge, charge_i |=> level_q <= LEVEL_BITS'(depth_i))

endmodule
