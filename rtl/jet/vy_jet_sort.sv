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

  row_ctl_t  row_top_ctl;
  jet_list_t row_top;

  vy_jet_sort_row u_sort_row (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .row_ctl_i(row_ctl_i),
      .jets_i   (jets_i),
      .row_ctl_o(row_top_ctl),
      .top_o    (row_top)
  );

  vy_jet_sort_merge u_sort_merge (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .row_ctl_i   (row_top_ctl),
      .top_i       (row_top),
      .list_valid_o(list_valid_o),
      .list_tag_o  (list_tag_o),
      .list_o      (list_o)
  );

  // ASSERTIONS
  `VY_ASSERT(a_list_latency, list_valid_o |-> $past(row_ctl_i.valid && row_ctl_i.last,
                                                    LAT_SORT_ROW + LAT_SORT_MERGE))
  `VY_ASSERT(a_tag_kept, list_valid_o |-> list_tag_o == $past(row_ctl_i.tag,
                                                              LAT_SORT_ROW + LAT_SORT_MERGE))
  `VY_ASSERT_KNOWN(a_row_valid_known, row_ctl_i.valid)

endmodule
