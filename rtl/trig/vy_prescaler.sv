// Fractional prescaler of one trigger item.
`include "vy_assert.svh"

module vy_prescaler
  import vy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  load_i,    // one clock per event, before its event clock
    input logic [PRESCALE_W-1:0] ratio_i,   // 8 fraction bits, read on load_i
    input logic                  update_i,  // the clock after the event clock
    input logic                  true_i,    // item true in the event, read on update_i

    output logic pass_o  // a true item passes in this event clock
);

  localparam logic [PRESCALE_W-1:0] RATIO_ONE = PRESCALE_W'(256);
  localparam int unsigned WHOLE_W = PRESCALE_W - 8;

  // RATIO LESS ONE
  // The ratio is taken with the jet list from the event's bank, which holds
  // still while the event is in flight, so the event clock reads registers only.
  logic                  below_one;
  logic [PRESCALE_W-1:0] excess;
  logic [PRESCALE_W-1:0] excess_q;  // max(ratio, 256) - 256

  assign below_one = ratio_i[PRESCALE_W-1:8] == '0;
  assign excess = below_one ? '0 : {ratio_i[PRESCALE_W-1:8] - WHOLE_W'(1), ratio_i[7:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excess_q <= '0;
    end else if (load_i) begin
      excess_q <= excess;
    end
  end

  // ACCUMULATOR
  logic [  PRESCALE_W:0] advanced;
  logic                  pass;
  logic                  pass_q;
  logic [  PRESCALE_W:0] remainder;
  logic [PRESCALE_W-1:0] acc_q;

  // acc + 256 >= ratio is acc >= excess, and acc + 256 - ratio is
  // acc - excess.
  assign advanced  = {1'b0, acc_q} + (PRESCALE_W + 1)'(RATIO_ONE);
  assign pass      = acc_q >= excess_q;
  assign remainder = {1'b0, acc_q} - {1'b0, excess_q};

  // The update follows the event clock, in which neither the accumulator
  // nor the excess changes, so the pass bit registered there is the one
  // that the event used. Taking it from the register keeps the compare out
  // of the accumulator loop, where synthesis put it in series with the
  // adder.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= 1'b0;
    end else begin
      pass_q <= pass;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (update_i && true_i) begin
      acc_q <= pass_q ? remainder[PRESCALE_W-1:0] : advanced[PRESCALE_W-1:0];
    end
  end

  assign pass_o = pass;

  // ASSERTIONS
  // The accumulator stays below the larger of the old and new ratio, so
  // neither update can overflow it.
  `VY_ASSERT(a_held_fits, update_i && true_i && !pass_q |-> !advanced[PRESCALE_W])
  `VY_ASSERT(a_remainder_fits, update_i && true_i && pass_q |-> !remainder[PRESCALE_W])
  `VY_ASSERT(a_pass_of_event, update_i |-> pass_q == pass)
  `VY_ASSERT(a_update_spacing, update_i |=> !update_i)
  `VY_ASSERT(a_excess_held, update_i |-> !$past(load_i))

endmodule
