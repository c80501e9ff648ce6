// Event jet sorter: per-row top 12, then the merge across rows.
`include "vy_assert.svh"

module vy_jet_sort
  import vy_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input row_ctl_t  row_ctl_i,
    input cjet_row_t jets_i,

    output logic       list_valid_o,
    output event_tag_t list_tag_o,
    output jet_list_t  list_o
);

  localparam int unsigned JET_FLAG_W = 1;  // sat

  row_ctl_t  row_top_ctl;
  jet_list_t row_top;

  vy_sort_row #(
      .SLOTS  (N_SLOTS),
      .ET_W   (JET_ET_W),
      .FLAG_W (JET_FLAG_W),
      .N_OUT  (N_JETS),
      .LATENCY(LAT_SORT_ROW)
  ) u_sort_row (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .row_ctl_i(row_ctl_i),
      .slots_i  (jets_i),
      .row_ctl_o(row_top_ctl),
      .top_o    (row_top)
  );

  vy_sort_merge #(
      .ET_W  (JET_ET_W),
      .FLAG_W(JET_FLAG_W),
      .N_OUT (N_JETS)
  ) u_sort_merge (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .row_ctl_i   (row_top_ctl),
      .top_i       (row_top),
      .list_valid_o(list_valid_o),
      .list_tag_o  (list_tag_o),
      .list_o      (list_o)
  );

  // ASSERTIONS
  `VY_ASSERT_INIT(a_slot_layout, $bits(cjet_t) == 1 + JET_FLAG_W + PHI_W + JET_ET_W)
  `VY_ASSERT_INIT(a_entry_layout, $bits(jet_t) == $bits(cjet_t) + ROW_W)
  `VY_ASSERT(a_list_latency, list_valid_o |-> $past(row_ctl_i.valid && row_ctl_i.last,
                                                    LAT_SORT_ROW + LAT_SORT_MERGE))
  `VY_ASSERT(a_tag_kept, list_valid_o |-> list_tag_o == $past(row_ctl_i.tag,
                                                              LAT_SORT_ROW + LAT_SORT_MERGE))
  `VY_ASSERT_KNOWN(a_row_valid_known, row_ctl_i.valid)

endmodule
