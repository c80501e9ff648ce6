// Pile-up density of the two newest events, kept by event-number parity until their records.
`include "vy_assert.svh"

module vy_jet_out_rho
  import vy_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition, no logic does.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input rho_t rho_i,

    // Read by the tag of the record, marked by read_i for the checks
    input  logic                        read_i,
    input  event_tag_t                  read_tag_i,
    output rho_value_t                  rho_o,
    output logic       [RHO_GOOD_W-1:0] good_o
);

  localparam int unsigned N_ENTRIES = 2;

  // The next event's value arrives 81 clocks after this one's and before this
  // event's decision, so one entry per event-number parity is kept. An entry
  // is written again two events later, 162 clocks on.
  rho_t [N_ENTRIES-1:0] entry_q;  // valid set once written

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else if (rho_i.valid) begin
      entry_q[rho_i.tag.event_num[0]] <= rho_i;
    end
  end

  // READ
  logic read_index;
  rho_t entry;

  assign read_index = read_tag_i.event_num[0];
  assign entry = entry_q[read_index];
  assign rho_o = entry.rho;
  assign good_o = entry.good;

  // ASSERTIONS
`ifdef VY_ASSERTIONS_ON
  logic entry_matches;
  logic other_is_next;

  assign entry_matches = entry.tag.bcid == read_tag_i.bcid &&
      entry.tag.event_num == read_tag_i.event_num;
  assign other_is_next = entry_q[!read_index].valid &&
      entry_q[!read_index].tag.event_num == read_tag_i.event_num + 1'b1;
`endif

  `VY_ASSERT(a_rho_written, read_i |-> entry.valid)
  `VY_ASSERT(a_rho_tag, read_i |-> entry_matches)
  `VY_COVER(c_rho_next_held, read_i && entry.valid && other_is_next)

  // Bank not compared
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bank;
  assign unused_bank = entry.tag.bank ^ read_tag_i.bank;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
