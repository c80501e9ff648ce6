// Merge of the per-row top lists into the event list.
`include "vy_assert.svh"

module vy_sort_merge
  import vy_pkg::*;
#(
    parameter int unsigned ET_W = 16,
    parameter int unsigned FLAG_W = 1,
    parameter int unsigned N_OUT = 12,
    parameter int unsigned ENTRY_W = 1 + FLAG_W + ROW_W + PHI_W + ET_W  // {valid, flags, row, phi, et}
) (
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Rows are told apart by first and last, not by their index.
    /* verilator lint_off UNUSEDSIGNAL */
    input row_ctl_t                          row_ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [N_OUT-1:0][ENTRY_W-1:0] top_i,

    output logic                                list_valid_o,
    output event_tag_t                          list_tag_o,
    output logic       [N_OUT-1:0][ENTRY_W-1:0] list_o
);

  localparam int unsigned KEY_W = 1 + ET_W + ROW_W + PHI_W;
  // Only pairs (i, j) with i + j < N_OUT can decide a place in the list.
  localparam int unsigned N_TRI = N_OUT * (N_OUT + 1) / 2;
  localparam int unsigned COUNT_W = $clog2(N_OUT + 1);
  localparam int unsigned POS_W = $clog2(3 * N_OUT);
  localparam int unsigned N_BEHIND = 6;  // counts of the three list pairs, both ways
  localparam int unsigned PHI_LSB = ET_W;
  localparam int unsigned ROW_LSB = ET_W + PHI_W;
  localparam int unsigned ENTRY_VALID = ENTRY_W - 1;

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [N_OUT-1:0][ENTRY_W-1:0] list_t;
  typedef logic [KEY_W-1:0] key_t;
  typedef logic [N_TRI-1:0] tri_t;
  typedef logic [POS_W-1:0] pos_t;

  // Higher key first: ET high, then row low, then phi low. Empty entries
  // are all zero and share one key below every valid entry.
  // The flags take no part in the order.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic key_t entry_key(input entry_t entry);
    /* verilator lint_on UNUSEDSIGNAL */
    return {entry[ENTRY_VALID], entry[ET_W-1:0], ~entry[ROW_LSB+:ROW_W], ~entry[PHI_LSB+:PHI_W]};
  endfunction

  function automatic int tri_index(input int first, input int second);
    return first * N_OUT - (first * (first - 1)) / 2 + second;
  endfunction

  // Bit (i, j) is set when entry i of the first list is at least entry j of
  // the second, so ties go to the first list.
  function automatic tri_t compare_lists(input list_t first, input list_t second);
    tri_t first_wins;
    first_wins = '0;
    for (int i = 0; i < N_OUT; i++) begin
      for (int j = 0; i + j < N_OUT; j++) begin
        first_wins[tri_index(i, j)] = entry_key(first[i]) >= entry_key(second[j]);
      end
    end
    return first_wins;
  endfunction

  // Entries of the second list that beat entry i of the first.
  function automatic logic [N_OUT-1:0] lost_to_second(input tri_t first_wins, input int i);
    logic [N_OUT-1:0] lost;
    lost = '0;
    for (int j = 0; i + j < N_OUT; j++) begin
      lost[j] = !first_wins[tri_index(i, j)];
    end
    return lost;
  endfunction

  // Entries of the first list that beat entry j of the second.
  function automatic logic [N_OUT-1:0] lost_to_first(input tri_t first_wins, input int j);
    logic [N_OUT-1:0] lost;
    lost = '0;
    for (int i = 0; i + j < N_OUT; i++) begin
      lost[i] = first_wins[tri_index(i, j)];
    end
    return lost;
  endfunction

  // ACCUMULATOR MERGE, FIRST CLOCK
  // Rows alternate between accumulators A and B, starting with A. Each one
  // takes a row every second clock, so its loop holds two register stages,
  // the compare here and the select below.
  list_t acc_a_q;
  list_t acc_b_q;
  logic  toggle_q;
  logic  b_fresh_q;
  logic  open_q;

  logic  row_valid;
  logic  row_first;
  logic  row_last;
  logic  dest_b;
  logic  acc_zero;
  list_t acc_in;

  assign row_valid = row_ctl_i.valid;
  assign row_first = row_ctl_i.first;
  assign row_last = row_ctl_i.last;
  assign dest_b = !row_first && toggle_q;
  assign acc_zero = row_first || (dest_b && b_fresh_q);

  always_comb begin
    if (acc_zero) begin
      acc_in = '0;
    end else if (dest_b) begin
      acc_in = acc_b_q;
    end else begin
      acc_in = acc_a_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      toggle_q <= 1'b0;
      b_fresh_q <= 1'b1;
      open_q <= 1'b0;
    end else if (row_valid) begin
      toggle_q <= row_first || !toggle_q;
      b_fresh_q <= row_first || (b_fresh_q && !dest_b);
      open_q <= !row_last && (row_first || open_q);
    end
  end

  logic m2_write_q;
  logic m2_dest_b_q;
  logic m2_acc_zero_q;
  tri_t acc_wins_q;
  list_t new_q;
  logic f1_go_q;
  logic f1_y_zero_q;
  event_tag_t f1_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m2_write_q <= 1'b0;
      m2_dest_b_q <= 1'b0;
      m2_acc_zero_q <= 1'b0;
      f1_go_q <= 1'b0;
      f1_y_zero_q <= 1'b0;
      f1_tag_q <= '0;
    end else begin
      m2_write_q <= row_valid && !row_last;
      m2_dest_b_q <= dest_b;
      m2_acc_zero_q <= acc_zero;
      f1_go_q <= row_valid && row_last && (open_q || row_first);
      f1_y_zero_q <= !dest_b && (row_first || b_fresh_q);
      f1_tag_q <= row_ctl_i.tag;
    end
  end

  always_ff @(posedge clk_i) begin
    acc_wins_q <= compare_lists(acc_in, top_i);
    new_q <= top_i;
  end

  // ACCUMULATOR MERGE, SECOND CLOCK
  // The entry at place p is acc[i] when exactly p - i new entries beat it,
  // read off the thermometer of compare bits, and likewise for new[j].
  list_t acc_old;
  list_t merged;

  always_comb begin
    if (m2_acc_zero_q) begin
      acc_old = '0;
    end else if (m2_dest_b_q) begin
      acc_old = acc_b_q;
    end else begin
      acc_old = acc_a_q;
    end
  end

  always_comb begin
    for (int p = 0; p < N_OUT; p++) begin
      merged[p] = '0;
      for (int i = 0; i < p; i++) begin
        if (!acc_wins_q[tri_index(i, p-i-1)] && acc_wins_q[tri_index(i, p-i)]) begin
          merged[p] = merged[p] | acc_old[i];
        end
      end
      if (acc_wins_q[tri_index(p, 0)]) begin
        merged[p] = merged[p] | acc_old[p];
      end
      for (int j = 0; j < p; j++) begin
        if (acc_wins_q[tri_index(p-j-1, j)] && !acc_wins_q[tri_index(p-j, j)]) begin
          merged[p] = merged[p] | new_q[j];
        end
      end
      if (!acc_wins_q[tri_index(0, p)]) begin
        merged[p] = merged[p] | new_q[p];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (m2_write_q && !m2_dest_b_q) begin
      acc_a_q <= merged;
    end
    if (m2_write_q && m2_dest_b_q) begin
      acc_b_q <= merged;
    end
  end

  // FINAL MERGE, FIRST CLOCK
  // The last row is not written back. X is the accumulator it was compared
  // with, Y the other one. Its compare bits against X are reused, so only
  // Y needs new compares. The counts wait for the second clock, because the
  // accumulator select and the compares fill this one.
  list_t final_x;
  list_t final_y;
  tri_t  x_wins_y;
  tri_t  y_wins_new;

  always_comb begin
    final_x = acc_old;
    if (f1_y_zero_q) begin
      final_y = '0;
    end else if (m2_dest_b_q) begin
      final_y = acc_a_q;
    end else begin
      final_y = acc_b_q;
    end
    x_wins_y   = compare_lists(final_x, final_y);
    y_wins_new = compare_lists(final_y, new_q);
  end

  tri_t x_wins_last_q;
  tri_t x_wins_y_q;
  tri_t y_wins_last_q;
  list_t last_q;
  logic f2_go_q;
  logic f2_dest_b_q;
  logic f2_x_zero_q;
  logic f2_y_zero_q;
  event_tag_t f2_tag_q;

  // The last row and the compare bits are held here because the next
  // event's rows may already pass through the first merge clock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_go_q <= 1'b0;
      f2_dest_b_q <= 1'b0;
      f2_x_zero_q <= 1'b0;
      f2_y_zero_q <= 1'b0;
      f2_tag_q <= '0;
    end else begin
      f2_go_q <= f1_go_q;
      if (f1_go_q) begin
        f2_dest_b_q <= m2_dest_b_q;
        f2_x_zero_q <= m2_acc_zero_q;
        f2_y_zero_q <= f1_y_zero_q;
        f2_tag_q <= f1_tag_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (f1_go_q) begin
      x_wins_last_q <= acc_wins_q;
      x_wins_y_q <= x_wins_y;
      y_wins_last_q <= y_wins_new;
      last_q <= new_q;
    end
  end

  // FINAL MERGE, SECOND CLOCK
  // Every entry gets its place as its index plus two counts, and each place
  // of the event list takes its entry.
  pos_t [N_OUT-1:0] pos_x;
  pos_t [N_OUT-1:0] pos_y;
  pos_t [N_OUT-1:0] pos_new;
  list_t hold_x;
  list_t hold_y;
  list_t list_d;

  for (genvar k = 0; k < N_OUT; k++) begin : g_pos
    // x behind last, x behind y, y behind x, y behind last, last behind x,
    // last behind y
    logic [N_BEHIND-1:0][  N_OUT-1:0] lost;
    logic [N_BEHIND-1:0][COUNT_W-1:0] lost_count;

    assign lost[0] = lost_to_second(x_wins_last_q, k);
    assign lost[1] = lost_to_second(x_wins_y_q, k);
    assign lost[2] = lost_to_first(x_wins_y_q, k);
    assign lost[3] = lost_to_second(y_wins_last_q, k);
    assign lost[4] = lost_to_first(x_wins_last_q, k);
    assign lost[5] = lost_to_first(y_wins_last_q, k);

    for (genvar c = 0; c < N_BEHIND; c++) begin : g_count
      vy_popcount #(
          .WIDTH  (N_OUT),
          .COUNT_W(COUNT_W)
      ) u_count (
          .bits_i (lost[c]),
          .count_o(lost_count[c])
      );
    end

    assign pos_x[k]   = pos_t'(k) + pos_t'(lost_count[0]) + pos_t'(lost_count[1]);
    assign pos_y[k]   = pos_t'(k) + pos_t'(lost_count[2]) + pos_t'(lost_count[3]);
    assign pos_new[k] = pos_t'(k) + pos_t'(lost_count[4]) + pos_t'(lost_count[5]);
  end

  always_comb begin
    hold_x = '0;
    hold_y = '0;
    if (!f2_x_zero_q) begin
      hold_x = f2_dest_b_q ? acc_b_q : acc_a_q;
    end
    if (!f2_y_zero_q) begin
      hold_y = f2_dest_b_q ? acc_a_q : acc_b_q;
    end
  end

  always_comb begin
    for (int p = 0; p < N_OUT; p++) begin
      list_d[p] = '0;
      for (int k = 0; k <= p; k++) begin
        if (pos_x[k] == pos_t'(p)) begin
          list_d[p] = list_d[p] | hold_x[k];
        end
        if (pos_y[k] == pos_t'(p)) begin
          list_d[p] = list_d[p] | hold_y[k];
        end
        if (pos_new[k] == pos_t'(p)) begin
          list_d[p] = list_d[p] | last_q[k];
        end
      end
    end
  end

  logic list_valid_q;
  event_tag_t list_tag_q;
  list_t list_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_valid_q <= 1'b0;
      list_tag_q <= '0;
      list_q <= '0;
    end else begin
      list_valid_q <= f2_go_q;
      if (f2_go_q) begin
        list_tag_q <= f2_tag_q;
        list_q <= list_d;
      end
    end
  end

  assign list_valid_o = list_valid_q;
  assign list_tag_o = list_tag_q;
  assign list_o = list_q;

  // ASSERTIONS
  `VY_ASSERT_INIT(a_list_length, N_OUT >= 2)
  `VY_ASSERT_INIT(a_width_matches, ENTRY_W == 1 + FLAG_W + ROW_W + PHI_W + ET_W)
  `VY_ASSERT(a_list_latency,
             row_valid && row_last && (open_q || row_first) |-> ##LAT_SORT_MERGE list_valid_o)
  `VY_ASSERT(a_list_from_last_row, list_valid_o |-> $past(row_valid && row_last, LAT_SORT_MERGE))
  `VY_ASSERT(a_list_stable, !list_valid_o |-> $stable(list_o) && $stable(list_tag_o))
  `VY_ASSERT_KNOWN(a_row_valid_known, row_valid)

`ifdef VY_ASSERTIONS_ON
  logic [N_OUT-1:0][3*N_OUT-1:0] place_hits;

  always_comb begin
    place_hits = '0;
    for (int p = 0; p < N_OUT; p++) begin
      for (int k = 0; k <= p; k++) begin
        place_hits[p][k] = pos_x[k] == pos_t'(p);
        place_hits[p][N_OUT+k] = pos_y[k] == pos_t'(p);
        place_hits[p][2*N_OUT+k] = pos_new[k] == pos_t'(p);
      end
    end
  end
`endif

  for (genvar p = 0; p < N_OUT; p++) begin : g_place_check
    `VY_ASSERT(a_place_onehot, f2_go_q |-> $onehot(place_hits[p]))
    `VY_ASSERT(a_empty_zero, !list_o[p][ENTRY_VALID] |-> list_o[p] == '0)
  end

  for (genvar p = 0; p + 1 < N_OUT; p++) begin : g_order_check
    `VY_ASSERT(a_input_sorted, row_valid |-> entry_key(top_i[p]) >= entry_key(top_i[p+1]))
    `VY_ASSERT(a_valid_first, !list_o[p][ENTRY_VALID] |-> !list_o[p+1][ENTRY_VALID])
    `VY_ASSERT(a_sorted, list_valid_o |-> entry_key(list_o[p]) >= entry_key(list_o[p+1]))
    `VY_ASSERT(
        a_distinct,
        list_valid_o && list_o[p+1][ENTRY_VALID] |-> entry_key(list_o[p]) != entry_key(list_o[p+1]))
  end

  `VY_COVER(c_full_list, list_valid_o && list_o[N_OUT-1][ENTRY_VALID])
  `VY_COVER(c_empty_list, list_valid_o && !list_o[0][ENTRY_VALID])

endmodule
