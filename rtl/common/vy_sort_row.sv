// Top entries of the slots of one row, by rank.
`include "vy_assert.svh"

module vy_sort_row
  import vy_pkg::*;
#(
    parameter int unsigned SLOTS = 18,
    parameter int unsigned ET_W = 16,
    parameter int unsigned FLAG_W = 1,
    parameter int unsigned N_OUT = 12,
    parameter int unsigned LATENCY = 4,  // checked against the four stages below
    parameter int unsigned SLOT_WORD_W = 1 + FLAG_W + PHI_W + ET_W,  // {valid, flags, phi, et}
    parameter int unsigned ENTRY_W = 1 + FLAG_W + ROW_W + PHI_W + ET_W  // {valid, flags, row, phi, et}
) (
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input row_ctl_t                              row_ctl_i,
    input logic     [SLOTS-1:0][SLOT_WORD_W-1:0] slots_i,

    output row_ctl_t                          row_ctl_o,
    output logic     [N_OUT-1:0][ENTRY_W-1:0] top_o
);

  localparam int unsigned SLOT_KEY_W = 1 + ET_W + PHI_W;
  localparam int unsigned N_SLOT_PAIRS = SLOTS * (SLOTS - 1) / 2;
  localparam int unsigned RANK_W = $clog2(SLOTS);
  localparam int unsigned N_OTHERS = SLOTS - 1;
  localparam int unsigned PHI_LSB = ET_W;
  localparam int unsigned FLAGS_LSB = ET_W + PHI_W;
  localparam int unsigned SLOT_VALID = SLOT_WORD_W - 1;
  localparam int unsigned ENTRY_VALID = ENTRY_W - 1;

  typedef logic [SLOT_VALID-1:0] slot_t;  // {flags, phi, et}
  typedef logic [SLOTS-1:0][SLOT_VALID-1:0] slot_row_t;
  typedef logic [SLOT_KEY_W-1:0] slot_key_t;
  typedef logic [RANK_W-1:0] rank_t;
  typedef logic [N_OUT-1:0][SLOTS-1:0] place_t;

  // Higher key first. Within a row only ET and phi decide, and empty slots
  // share the lowest key.
  // The flags take no part in the order.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_key_t slot_key(input logic valid, input slot_t slot);
    /* verilator lint_on UNUSEDSIGNAL */
    return valid ? {1'b1, slot[ET_W-1:0], ~slot[PHI_LSB+:PHI_W]} : '0;
  endfunction

  function automatic int unsigned pair_index(input int unsigned low, input int unsigned high);
    return low * SLOTS - (low * (low + 1)) / 2 + (high - low - 1);
  endfunction

  // INPUT REGISTER
  // The valid bits of the slots travel with reset beside the slot words.
  row_ctl_t  ctl0_q;
  logic [SLOTS-1:0] valid0_q;
  slot_row_t slots0_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl0_q   <= '0;
      valid0_q <= '0;
    end else begin
      ctl0_q <= row_ctl_i;
      for (int s = 0; s < SLOTS; s++) begin
        valid0_q[s] <= slots_i[s][SLOT_VALID];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < SLOTS; s++) begin
      slots0_q[s] <= slots_i[s][SLOT_VALID-1:0];
    end
  end

  // PAIR COMPARE
  // Bit (low, high) is set when the higher slot beats the lower one. A tie
  // goes to the lower slot, so ranks are distinct even among empty slots.
  logic [N_SLOT_PAIRS-1:0] high_wins_d;
  logic [N_SLOT_PAIRS-1:0] high_wins1_q;
  row_ctl_t ctl1_q;
  logic [SLOTS-1:0] valid1_q;
  slot_row_t slots1_q;

  always_comb begin
    high_wins_d = '0;
    for (int low = 0; low < SLOTS; low++) begin
      for (int high = low + 1; high < SLOTS; high++) begin
        high_wins_d[pair_index(low, high)] = slot_key(valid0_q[high], slots0_q[high]) >
            slot_key(valid0_q[low], slots0_q[low]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl1_q   <= '0;
      valid1_q <= '0;
    end else begin
      ctl1_q   <= ctl0_q;
      valid1_q <= valid0_q;
    end
  end

  always_ff @(posedge clk_i) begin
    high_wins1_q <= high_wins_d;
    slots1_q <= slots0_q;
  end

  // RANK
  // Each slot counts the other slots that beat it.
  logic [SLOTS-1:0][N_OTHERS-1:0] beaten_by;

  always_comb begin
    beaten_by = '0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int other = 0; other < SLOTS; other++) begin
        if (other < s) begin
          beaten_by[s][other] = !high_wins1_q[pair_index(other, s)];
        end else if (other > s) begin
          beaten_by[s][other-1] = high_wins1_q[pair_index(s, other)];
        end
      end
    end
  end

  rank_t [SLOTS-1:0] rank;
  place_t place_d;

  for (genvar s = 0; s < SLOTS; s++) begin : g_rank
    vy_popcount #(
        .WIDTH  (N_OTHERS),
        .COUNT_W(RANK_W)
    ) u_count (
        .bits_i (beaten_by[s]),
        .count_o(rank[s])
    );
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int p = 0; p < N_OUT; p++) begin
        place_d[p][s] = (rank[s] == rank_t'(p));
      end
    end
  end

  place_t place2_q;
  row_ctl_t ctl2_q;
  logic [SLOTS-1:0] valid2_q;
  slot_row_t slots2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl2_q   <= '0;
      valid2_q <= '0;
      place2_q <= '0;
    end else begin
      ctl2_q   <= ctl1_q;
      valid2_q <= valid1_q;
      place2_q <= place_d;
    end
  end

  always_ff @(posedge clk_i) begin
    slots2_q <= slots1_q;
  end

  // SELECT
  logic [N_OUT-1:0][ENTRY_W-1:0] top_d;

  always_comb begin
    for (int p = 0; p < N_OUT; p++) begin
      top_d[p] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (place2_q[p][s] && valid2_q[s]) begin
          top_d[p] = top_d[p] | {
            1'b1,
            slots2_q[s][FLAGS_LSB+:FLAG_W],
            ctl2_q.row,
            slots2_q[s][PHI_LSB+:PHI_W],
            slots2_q[s][ET_W-1:0]
          };
        end
      end
    end
  end

  row_ctl_t ctl3_q;
  logic [N_OUT-1:0][ENTRY_W-1:0] top3_q;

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
  `VY_ASSERT_INIT(a_latency_stages, LATENCY == 4)
  `VY_ASSERT_INIT(a_slots_fill_list, SLOTS >= N_OUT && N_OUT >= 2)
  `VY_ASSERT_INIT(a_widths_match,
                  SLOT_WORD_W == 1 + FLAG_W + PHI_W + ET_W && ENTRY_W == SLOT_WORD_W + ROW_W)
  `VY_ASSERT(a_row_latency, row_ctl_o.valid |-> $past(row_ctl_i.valid, LATENCY))

  for (genvar p = 0; p < N_OUT; p++) begin : g_place_check
    `VY_ASSERT(a_place_onehot, ctl2_q.valid |-> $onehot(place2_q[p]))
  end

  for (genvar p = 0; p + 1 < N_OUT; p++) begin : g_order_check
    `VY_ASSERT(a_valid_first,
               row_ctl_o.valid && !top_o[p][ENTRY_VALID] |-> !top_o[p+1][ENTRY_VALID])
    `VY_ASSERT(a_sorted,
               row_ctl_o.valid && top_o[p+1][ENTRY_VALID] |->
                   {top_o[p][ET_W-1:0], ~top_o[p][PHI_LSB+:PHI_W]} >
                   {top_o[p+1][ET_W-1:0], ~top_o[p+1][PHI_LSB+:PHI_W]})
  end

  for (genvar p = 0; p < N_OUT; p++) begin : g_empty_check
    `VY_ASSERT(a_empty_zero, row_ctl_o.valid && !top_o[p][ENTRY_VALID] |-> top_o[p] == '0)
  end

endmodule
