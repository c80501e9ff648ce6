// Jet pile-up term of each centre row from the event RHO and the row area.
`include "vy_assert.svh"

module vy_jet_rho_term
  import vy_pkg::*;
#(
    parameter int unsigned LATENCY = 13
) (
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic      [1:0]             pu_mode_i,
    input rho_area_t [1:0][N_ROWS-1:0] area_i,
    input rho_t                        rho_i,

    // Row control, as it enters the window unit
    input row_ctl_t row_ctl_i,

    // Pile-up of the row that entered LATENCY clocks before
    output logic      rho_mode_o,  // row of a bank in RHO mode
    output rho_term_t term_o
);

  localparam int unsigned SELECT_TAP = LATENCY - 3;  // area select, then two multiply stages
  localparam int unsigned MULTIPLY_TAP = SELECT_TAP + 1;  // stage that reads RHO
  localparam int unsigned HALF_W = RHO_AREA_W / 2;
  localparam int unsigned PARTIAL_W = RHO_W + HALF_W;
  localparam int unsigned PRODUCT_W = RHO_W + RHO_AREA_W;
  localparam int unsigned TERM_SHIFT = RHO_FRAC_W + RHO_AREA_FRAC_W;

  // ROW CONTROL
  row_ctl_t [LATENCY:1] ctl_q;  // row_ctl_i of k clocks before in ctl_q[k]

  vy_delay #(
      .WIDTH($bits(row_ctl_t)),
      .DEPTH(LATENCY)
  ) u_ctl_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(row_ctl_i),
      .taps_o(ctl_q)
  );

  // RHO CAPTURE
  // One register is enough. In the chip the pulse comes at phase 82, after
  // the multiply of row 63 of the event before (phase 71) and before that
  // of row 0 (phase 89).
  rho_value_t rho_q;
  event_tag_t rho_tag_q;
  logic captured_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rho_q      <= '0;
      rho_tag_q  <= '0;
      captured_q <= 1'b0;
    end else if (rho_i.valid) begin
      rho_q      <= rho_i.rho;
      rho_tag_q  <= rho_i.tag;
      captured_q <= 1'b1;
    end
  end

  // The good-lane count goes to the record only.
  logic unused_rho;
  assign unused_rho = ^rho_i.good;

  // AREA OF THE ROW
  row_t select_row;
  logic select_bank;
  rho_area_t area_q;
  logic mode1_q;

  assign select_row  = ctl_q[SELECT_TAP].row;
  assign select_bank = ctl_q[SELECT_TAP].tag.bank;

  always_ff @(posedge clk_i) begin
    area_q <= area_i[select_bank][select_row];
  end

  // MULTIPLY
  // Two partial products of RHO by the area halves, then their sum.
  logic [PARTIAL_W-1:0] low_q;
  logic [PARTIAL_W-1:0] high_q;
  logic mode2_q;

  always_ff @(posedge clk_i) begin
    low_q  <= PARTIAL_W'(rho_q) * PARTIAL_W'(area_q[HALF_W-1:0]);
    high_q <= PARTIAL_W'(rho_q) * PARTIAL_W'(area_q[RHO_AREA_W-1:HALF_W]);
  end

  logic [PRODUCT_W-1:0] product;
  rho_term_t term_q;
  logic mode3_q;

  assign product = (PRODUCT_W'(high_q) << HALF_W) + PRODUCT_W'(low_q);

  always_ff @(posedge clk_i) begin
    term_q <= RHO_TERM_W'(product >> TERM_SHIFT);
  end

  // Mode follows the row through the same stages.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode1_q <= 1'b0;
      mode2_q <= 1'b0;
      mode3_q <= 1'b0;
    end else begin
      mode1_q <= ctl_q[SELECT_TAP].valid && pu_mode_i[select_bank];
      mode2_q <= mode1_q;
      mode3_q <= mode2_q;
    end
  end

  assign rho_mode_o = mode3_q;
  assign term_o     = term_q;

  // ASSERTIONS
  `VY_ASSERT_INIT(a_latency_fits, LATENCY >= 4)
  `VY_ASSERT(a_rho_pulse, rho_i.valid |=> !rho_i.valid)

  // Only the stages in use are read from the taps.
  logic unused_ctl;
  assign unused_ctl = ^ctl_q;

`ifdef VY_ASSERTIONS_ON
  logic multiply_valid;
  logic multiply_first;
  event_tag_t multiply_tag;

  assign multiply_valid = ctl_q[MULTIPLY_TAP].valid;
  assign multiply_first = multiply_valid && ctl_q[MULTIPLY_TAP].first;
  assign multiply_tag   = ctl_q[MULTIPLY_TAP].tag;

  // Events whose row 0 has reached the multiply since reset
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else if (multiply_first) begin
      live_q <= 1'b1;
    end
  end

  logic rho_of_event;
  logic rho_same_number;

  assign rho_of_event = captured_q && (rho_tag_q == multiply_tag);
  assign rho_same_number = captured_q && (rho_tag_q.event_num == multiply_tag.event_num);

  // Once a RHO has come, every event needs its own by its row 0. An event in
  // RHO mode needs one in any case.
  `VY_ASSERT(a_rho_of_first_row, multiply_first && (captured_q || mode1_q) |-> rho_of_event)

  // The event cut by a reset has no row 0 here and is left out.
  `VY_ASSERT(a_rho_of_own_event,
             multiply_valid && mode1_q && (live_q || multiply_first) |-> rho_same_number)

  `VY_ASSERT(a_term_exact, multiply_valid |-> ##2 (term_q == rho_term($past(rho_q, 2),
                                                                      $past(area_q, 2))))
  `VY_ASSERT(a_mode_on_rows, rho_mode_o |-> ctl_q[LATENCY].valid)
`endif

endmodule
