// Top 12 of the 18 calibrated slots of one row, by rank.
`include "vy_assert.svh"

module vy_jet_sort_row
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

    output row_ctl_t  row_ctl_o,
    output jet_list_t top_o
);

  localparam int unsigned SLOT_KEY_W = 1 + JET_ET_W + PHI_W;
  localparam int unsigned N_SLOT_PAIRS = N_SLOTS * (N_SLOTS - 1) / 2;
  localparam int unsigned RANK_W = $clog2(N_SLOTS);

  typedef logic [SLOT_KEY_W-1:0] slot_key_t;
  typedef logic [RANK_W-1:0] rank_t;

  // Higher key first. Within a row only ET and phi decide, and empty slots
  // share the lowest key.
  // The saturation flag takes no part in the order.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_key_t slot_key(input cjet_t jet);
    /* verilator lint_on UNUSEDSIGNAL */
    return jet.valid ? {1'b1, jet.et, ~jet.phi} : '0;
  endfunction

  function automatic int unsigned pair_index(input int unsigned low, input int unsigned high);
    return low * N_SLOTS - (low * (low + 1)) / 2 + (high - low - 1);
  endfunction

  // Balanced count of the 18 beat flags of one slot.
  function automatic rank_t count_beats(input logic [N_SLOTS-1:0] beats);
    logic [5:0][1:0] count3;
    logic [2:0][2:0] count6;
    for (int g = 0; g < 6; g++) begin
      count3[g] = 2'(beats[3*g]) + 2'(beats[3*g+1]) + 2'(beats[3*g+2]);
    end
    for (int h = 0; h < 3; h++) begin
      count6[h] = 3'(count3[2*h]) + 3'(count3[2*h+1]);
    end
    return rank_t'(count6[0]) + rank_t'(count6[1]) + rank_t'(count6[2]);
  endfunction

  // INPUT REGISTER
  row_ctl_t  ctl0_q;
  cjet_row_t jets0_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl0_q <= '0;
    end else begin
      ctl0_q <= row_ctl_i;
    end
  end

  always_ff @(posedge clk_i) begin
    jets0_q <= jets_i;
  end

  // PAIR COMPARE
  // Bit (low, high) is set when the higher slot beats the lower one. A tie
  // goes to the lower slot, so ranks are distinct even among empty slots.
  logic [N_SLOT_PAIRS-1:0] high_wins_d;
  logic [N_SLOT_PAIRS-1:0] high_wins1_q;
  row_ctl_t ctl1_q;
  cjet_row_t jets1_q;

  always_comb begin
    high_wins_d = '0;
    for (int low = 0; low < N_SLOTS; low++) begin
      for (int high = low + 1; high < N_SLOTS; high++) begin
        high_wins_d[pair_index(low, high)] = slot_key(jets0_q[high]) > slot_key(jets0_q[low]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl1_q <= '0;
    end else begin
      ctl1_q <= ctl0_q;
    end
  end

  always_ff @(posedge clk_i) begin
    high_wins1_q <= high_wins_d;
    jets1_q <= jets0_q;
  end

  // RANK AND PLACE
  logic [N_JETS-1:0][N_SLOTS-1:0] place_d;
  logic [N_JETS-1:0][N_SLOTS-1:0] place2_q;
  row_ctl_t ctl2_q;
  cjet_row_t jets2_q;

  always_comb begin
    for (int s = 0; s < N_SLOTS; s++) begin
      logic [N_SLOTS-1:0] beaten_by;
      rank_t rank;
      for (int other = 0; other < N_SLOTS; other++) begin
        if (other < s) begin
          beaten_by[other] = !high_wins1_q[pair_index(other, s)];
        end else if (other > s) begin
          beaten_by[other] = high_wins1_q[pair_index(s, other)];
        end else begin
          beaten_by[other] = 1'b0;
        end
      end
      rank = count_beats(beaten_by);
      for (int p = 0; p < N_JETS; p++) begin
        place_d[p][s] = (rank == rank_t'(p));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl2_q <= '0;
    end else begin
      ctl2_q <= ctl1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    place2_q <= place_d;
    jets2_q  <= jets1_q;
  end

  // SELECT
  jet_list_t top_d;

  always_comb begin
    for (int p = 0; p < N_JETS; p++) begin
      top_d[p] = '0;
      for (int s = 0; s < N_SLOTS; s++) begin
        if (place2_q[p][s] && jets2_q[s].valid) begin
          top_d[p] = top_d[p] | {1'b1, jets2_q[s].sat, ctl2_q.row, jets2_q[s].phi, jets2_q[s].et};
        end
      end
    end
  end

  row_ctl_t  ctl3_q;
  jet_list_t top3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl3_q <= '0;
      top3_q <= '0;
    end else begin
      ctl3_q <= ctl2_q;
      top3_q <= top_d;
    end
  end

  assign row_ctl_o = ctl3_q;
  assign top_o = top3_q;

  // ASSERTIONS
  `VY_ASSERT_INIT(a_count_fits_slots, N_SLOTS == 18)
  `VY_ASSERT(a_row_latency, row_ctl_o.valid |-> $past(row_ctl_i.valid, LAT_SORT_ROW))

  for (genvar p = 0; p < N_JETS; p++) begin : g_place_check
    `VY_ASSERT(a_place_onehot, ctl2_q.valid |-> $onehot(place2_q[p]))
  end

  for (genvar p = 0; p + 1 < N_JETS; p++) begin : g_order_check
    `VY_ASSERT(a_valid_first, row_ctl_o.valid && !top_o[p].valid |-> !top_o[p+1].valid)
    `VY_ASSERT(a_sorted,
               row_ctl_o.valid && top_o[p+1].valid |->
                   {top_o[p].et, ~top_o[p].phi} > {top_o[p+1].et, ~top_o[p+1].phi})
  end

  for (genvar p = 0; p < N_JETS; p++) begin : g_empty_check
    `VY_ASSERT(a_empty_zero, row_ctl_o.valid && !top_o[p].valid |-> top_o[p] == '0)
  end

endmodule
