// Row terms of the event pile-up density for the e/gamma and tau isolation limits.
`include "vy_assert.svh"

module vy_cluster_rho
  import vy_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input rho_area_t [1:0][N_ROWS-1:0] eg_area_i,
    input rho_area_t [1:0][N_ROWS-1:0] tau_area_i,

    // Only the valid pulse, the value and, for the checks, the event number
    // are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input rho_t rho_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Row whose terms leave three clocks later. Only the row and the bank
    // select the areas, and the checks alone read the rest.
    /* verilator lint_off UNUSEDSIGNAL */
    input row_ctl_t row_ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output rho_term_t eg_term_o,
    output rho_term_t tau_term_o
);

  localparam int unsigned SPLIT = RHO_AREA_W / 2;  // area halves of the first stage
  localparam int unsigned PART_W = RHO_W + RHO_AREA_W - SPLIT;
  localparam int unsigned PRODUCT_W = RHO_W + RHO_AREA_W;
  localparam int unsigned TERM_SHIFT = RHO_FRAC_W + RHO_AREA_FRAC_W;

  typedef logic [PART_W-1:0] part_t;

  typedef struct packed {
    part_t high;
    part_t low;
  } partial_t;

  // RHO times the upper and the lower half of the area
  function automatic partial_t multiply_halves(input rho_value_t rho, input rho_area_t area);
    partial_t parts;
    parts.high = PART_W'(rho) * PART_W'(area[RHO_AREA_W-1:SPLIT]);
    parts.low  = PART_W'(rho) * PART_W'(area[SPLIT-1:0]);
    return parts;
  endfunction

  // Whole ET counts of the product of 4.12 and 10.6 fixed point
  function automatic rho_term_t term_of(input partial_t parts);
    logic [PRODUCT_W-1:0] product;
    product = (PRODUCT_W'(parts.high) << SPLIT) + PRODUCT_W'(parts.low);
    return rho_term_t'(product >> TERM_SHIFT);
  endfunction

  // CAPTURE
  // The last row of the previous event takes its first product at phase 65
  // of this one, so the pulse at phase 82 can replace the value.
  rho_value_t rho_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rho_q <= '0;
    end else if (rho_i.valid) begin
      rho_q <= rho_i.rho;
    end
  end

  // AREA OF THE ROW
  rho_area_t eg_area_q;
  rho_area_t tau_area_q;

  always_ff @(posedge clk_i) begin
    eg_area_q  <= eg_area_i[row_ctl_i.tag.bank][row_ctl_i.row];
    tau_area_q <= tau_area_i[row_ctl_i.tag.bank][row_ctl_i.row];
  end

  // MULTIPLY
  partial_t  eg_part_q;
  partial_t  tau_part_q;
  rho_term_t eg_term_q;
  rho_term_t tau_term_q;

  always_ff @(posedge clk_i) begin
    eg_part_q  <= multiply_halves(rho_q, eg_area_q);
    tau_part_q <= multiply_halves(rho_q, tau_area_q);
    eg_term_q  <= term_of(eg_part_q);
    tau_term_q <= term_of(tau_part_q);
  end

  assign eg_term_o  = eg_term_q;
  assign tau_term_o = tau_term_q;

  // ASSERTIONS
  `VY_ASSERT_INIT(a_term_holds_product, PRODUCT_W - TERM_SHIFT == RHO_TERM_W)
  `VY_ASSERT_KNOWN(a_rho_valid_known, rho_i.valid)

`ifdef VY_ASSERTIONS_ON
  // Row 0 of an event takes its first product one clock after its area is
  // selected, and must find the RHO of its own event in the capture.
  logic first_product_q;
  logic [EVNUM_W-1:0] row_event_q;
  logic [EVNUM_W-1:0] rho_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_product_q <= 1'b0;
      row_event_q     <= '0;
      rho_event_q     <= '0;
    end else begin
      first_product_q <= row_ctl_i.valid && (row_ctl_i.row == '0);
      row_event_q     <= row_ctl_i.tag.event_num;
      if (rho_i.valid) begin
        rho_event_q <= rho_i.tag.event_num;
      end
    end
  end

  `VY_ASSERT(a_rho_of_own_event, first_product_q |-> (rho_event_q == row_event_q))
`endif

endmodule
