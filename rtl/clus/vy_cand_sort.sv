// Event candidate sorter of one kind, with the count of candidates found.
`include "vy_assert.svh"

module vy_cand_sort
  import vy_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input row_ctl_t  row_ctl_i,
    input clus_row_t slots_i,

    output logic                          list_valid_o,
    output event_tag_t                    list_tag_o,
    output clus_list_t                    list_o,
    output logic       [CLUS_FOUND_W-1:0] found_o
);

  localparam int unsigned CLUS_FLAG_W = 2;  // {sat, iso}
  localparam int unsigned LAT_LIST = LAT_CLUS_SORT_ROW + LAT_SORT_MERGE;
  localparam int unsigned ROW_COUNT_W = $clog2(N_CLUS_SLOTS + 1);
  // The input register, the row count and the output register take three of
  // the clocks to the list, and a delay line the rest.
  localparam int unsigned FOUND_DELAY = LAT_LIST - 3;

  typedef logic [CLUS_FOUND_W-1:0] found_t;

  function automatic int unsigned listed_count(input found_t found);
    return (found < found_t'(N_CLUS)) ? 32'(found) : N_CLUS;
  endfunction

  function automatic logic [N_CLUS-1:0] list_valid_bits(input clus_list_t list);
    logic [N_CLUS-1:0] valid;
    for (int p = 0; p < N_CLUS; p++) begin
      valid[p] = list[p].valid;
    end
    return valid;
  endfunction

  // SORT
  row_ctl_t   row_top_ctl;
  clus_list_t row_top;

  vy_sort_row #(
      .SLOTS  (N_CLUS_SLOTS),
      .ET_W   (CLUS_ET_W),
      .FLAG_W (CLUS_FLAG_W),
      .N_OUT  (N_CLUS),
      .LATENCY(LAT_CLUS_SORT_ROW)
  ) u_sort_row (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .row_ctl_i(row_ctl_i),
      .slots_i  (slots_i),
      .row_ctl_o(row_top_ctl),
      .top_o    (row_top)
  );

  vy_sort_merge #(
      .ET_W  (CLUS_ET_W),
      .FLAG_W(CLUS_FLAG_W),
      .N_OUT (N_CLUS)
  ) u_sort_merge (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .row_ctl_i   (row_top_ctl),
      .top_i       (row_top),
      .list_valid_o(list_valid_o),
      .list_tag_o  (list_tag_o),
      .list_o      (list_o)
  );

  // FOUND COUNT, INPUT REGISTER
  logic count_valid0_q;
  logic count_first0_q;
  logic count_last0_q;
  logic [N_CLUS_SLOTS-1:0] slot_valid0_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid0_q <= 1'b0;
      count_first0_q <= 1'b0;
      count_last0_q  <= 1'b0;
      slot_valid0_q  <= '0;
    end else begin
      count_valid0_q <= row_ctl_i.valid;
      count_first0_q <= row_ctl_i.first;
      count_last0_q  <= row_ctl_i.last;
      for (int s = 0; s < N_CLUS_SLOTS; s++) begin
        slot_valid0_q[s] <= slots_i[s].valid;
      end
    end
  end

  // ROW COUNT
  logic [ROW_COUNT_W-1:0] row_count_d;
  logic [ROW_COUNT_W-1:0] row_count1_q;
  logic count_valid1_q;
  logic count_first1_q;
  logic count_last1_q;

  vy_popcount #(
      .WIDTH  (N_CLUS_SLOTS),
      .COUNT_W(ROW_COUNT_W)
  ) u_row_count (
      .bits_i (slot_valid0_q),
      .count_o(row_count_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid1_q <= 1'b0;
      count_first1_q <= 1'b0;
      count_last1_q  <= 1'b0;
      row_count1_q   <= '0;
    end else begin
      count_valid1_q <= count_valid0_q;
      count_first1_q <= count_first0_q;
      count_last1_q  <= count_last0_q;
      row_count1_q   <= row_count_d;
    end
  end

  // EVENT SUM
  // The first row restarts the sum. As in the merge, a last row gives a
  // result only when the first row of its event came after the reset.
  found_t sum_q;
  logic open_q;
  found_t sum_base;
  logic [CLUS_FOUND_W:0] sum_wide;
  found_t sum_d;
  logic event_done;

  assign sum_base = count_first1_q ? '0 : sum_q;
  assign sum_wide = {1'b0, sum_base} + (CLUS_FOUND_W + 1)'(row_count1_q);
  assign sum_d = sum_wide[CLUS_FOUND_W] ? CLUS_FOUND_MAX : sum_wide[CLUS_FOUND_W-1:0];
  assign event_done = count_valid1_q && count_last1_q && (open_q || count_first1_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q  <= '0;
      open_q <= 1'b0;
    end else if (count_valid1_q) begin
      sum_q  <= sum_d;
      open_q <= !count_last1_q && (count_first1_q || open_q);
    end
  end

  // ALIGN WITH THE LIST
  logic   [FOUND_DELAY-1:0] done_q;
  found_t [FOUND_DELAY-1:0] total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q  <= '0;
      total_q <= '0;
    end else begin
      done_q  <= {done_q[FOUND_DELAY-2:0], event_done};
      total_q <= {total_q[FOUND_DELAY-2:0], sum_d};
    end
  end

  found_t found_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q <= '0;
    end else if (done_q[FOUND_DELAY-1]) begin
      found_q <= total_q[FOUND_DELAY-1];
    end
  end

  assign found_o = found_q;

  // ASSERTIONS
  `VY_ASSERT_INIT(a_slot_layout, $bits(clus_slot_t) == 1 + CLUS_FLAG_W + PHI_W + CLUS_ET_W)
  `VY_ASSERT_INIT(a_entry_layout, $bits(clus_t) == $bits(clus_slot_t) + ROW_W)
  `VY_ASSERT_INIT(a_found_delay, FOUND_DELAY >= 2)
  `VY_ASSERT_INIT(a_list_before_jets, PHASE_CLUS_LIST <= PHASE_LIST)
  `VY_ASSERT(a_list_latency, list_valid_o |-> $past(row_ctl_i.valid && row_ctl_i.last, LAT_LIST))
  `VY_ASSERT(a_tag_kept, list_valid_o |-> list_tag_o == $past(row_ctl_i.tag, LAT_LIST))
  `VY_ASSERT(a_found_with_list, $past(done_q[FOUND_DELAY-1]) == list_valid_o)
  `VY_ASSERT(a_found_stable, !list_valid_o |-> $stable(found_o))
  `VY_ASSERT(a_found_fills_list, list_valid_o |-> $countones(list_valid_bits(list_o))
                                 == listed_count(found_o))
  `VY_ASSERT_KNOWN(a_row_valid_known, row_ctl_i.valid)

endmodule
