// Local maximum, pile-up subtraction, seed cut and row compaction.
`include "vy_assert.svh"

module vy_local_max
  import vy_pkg::*;
#(
    parameter int unsigned WINDOW_LAT = 12
) (
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input tower_et_t [1:0] seed_threshold_i,
    input row_t      [1:0] seed_row_min_i,
    input row_t      [1:0] seed_row_max_i,

    // Tower rows, as they enter the window unit
    input row_ctl_t row_ctl_i,
    input tower_et_t [N_PHI-1:0] row_et_i,

    // Window rows of the same centres, WINDOW_LAT clocks later
    input row_ctl_t    win_ctl_i,
    input window_row_t window_i,

    // RHO pile-up of the centre row one clock after its window row
    input logic      rho_mode_i,
    input rho_term_t rho_term_i,

    output row_ctl_t  row_ctl_o,
    output cand_row_t cands_o
);

  localparam int unsigned STAGES = 4;
  localparam int unsigned PAIR_W = STRIP_W + 1;
  localparam int unsigned PILEUP_W = STRIP_W + 2;
  localparam int unsigned NET_W = WIN_SUM_W + 2;  // signed

  typedef logic [N_PHI-1:0][WIN_SUM_W-1:0] sum_row_t;
  typedef logic [N_PHI-1:0][STRIP_W-1:0] strip_row_t;
  typedef logic [N_PHI-1:0][PILEUP_W-1:0] pileup_row_t;
  typedef logic [N_PHI-1:0][RAW_ET_W-1:0] raw_row_t;
  typedef logic [SLOT_SPAN-1:0] slot_bits_t;

  function automatic logic [STRIP_W-1:0] strip_max(input logic [STRIP_W-1:0] a,
                                                   input logic [STRIP_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // TOWER TEST
  logic [N_PHI-1:0] peak;

  // Only valid, row and bank of the row stream are used here.
  logic unused_ctl;
  assign unused_ctl = ^{row_ctl_i.first, row_ctl_i.last, row_ctl_i.tag.bcid,
                        row_ctl_i.tag.event_num};

  vy_local_max_peak #(
      .LATENCY(WINDOW_LAT)
  ) u_peak (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .seed_threshold_i(seed_threshold_i),
      .row_valid_i     (row_ctl_i.valid),
      .row_i           (row_ctl_i.row),
      .row_bank_i      (row_ctl_i.tag.bank),
      .row_et_i        (row_et_i),
      .peak_o          (peak)
  );

  // ROW CONTROL
  row_ctl_t [STAGES:1] ctl_q;  // win_ctl_i of k clocks before in ctl_q[k]

  vy_delay #(
      .WIDTH($bits(row_ctl_t)),
      .DEPTH(STAGES)
  ) u_ctl_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(win_ctl_i),
      .taps_o(ctl_q)
  );

  // SEED ROW RANGE
  // Taken from the row control one stage ahead, so the range flag leaves a
  // register beside the pile-up.
  row_t range_row;
  logic range_bank;
  logic seed_row2_q;  // centre row of stage 2 may hold a jet

  assign range_row  = ctl_q[1].row;
  assign range_bank = ctl_q[1].tag.bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_row2_q <= 1'b0;
    end else begin
      seed_row2_q <= (range_row >= seed_row_min_i[range_bank]) &&
          (range_row <= seed_row_max_i[range_bank]);
    end
  end

  // STRIP SUM AND LARGEST STRIP
  sum_row_t sum1_q;
  pileup_row_t strips1_q;
  strip_row_t largest1_q;
  logic [N_PHI-1:0] sat1_q;
  logic [N_PHI-1:0] peak1_q;

  for (genvar p = 0; p < N_PHI; p++) begin : g_strips
    logic [ PAIR_W-1:0] sum_top_bottom;
    logic [ PAIR_W-1:0] sum_sides;
    logic [STRIP_W-1:0] largest_top_bottom;
    logic [STRIP_W-1:0] largest_sides;
    logic [STRIP_W-1:0] largest;

    assign sum_top_bottom = PAIR_W'(window_i.strip_top[p]) + PAIR_W'(window_i.strip_bottom[p]);
    assign sum_sides = PAIR_W'(window_i.strip_left[p]) + PAIR_W'(window_i.strip_right[p]);
    assign largest_top_bottom = strip_max(window_i.strip_top[p], window_i.strip_bottom[p]);
    assign largest_sides = strip_max(window_i.strip_left[p], window_i.strip_right[p]);
    assign largest = strip_max(largest_top_bottom, largest_sides);

    always_ff @(posedge clk_i) begin
      strips1_q[p]  <= PILEUP_W'(sum_top_bottom) + PILEUP_W'(sum_sides);
      largest1_q[p] <= largest;
    end
  end

  always_ff @(posedge clk_i) begin
    sum1_q <= window_i.sum;
    sat1_q <= window_i.sat;
  end

  // PILE-UP
  sum_row_t sum2_q;
  pileup_row_t pileup2_q;
  logic [N_PHI-1:0] sat2_q;
  logic [N_PHI-1:0] peak2_q;

  for (genvar p = 0; p < N_PHI; p++) begin : g_pileup
    logic [PILEUP_W-1:0] donut;

    assign donut = strips1_q[p] - PILEUP_W'(largest1_q[p]);

    always_ff @(posedge clk_i) begin
      pileup2_q[p] <= rho_mode_i ? PILEUP_W'(rho_term_i) : donut;
    end
  end

  always_ff @(posedge clk_i) begin
    sum2_q <= sum1_q;
    sat2_q <= sat1_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak1_q <= '0;
      peak2_q <= '0;
    end else begin
      peak1_q <= peak;
      peak2_q <= peak1_q;
    end
  end

  // JET ET AND CANDIDATE CUT
  // A jet found outside the seed rows is dropped here, after every other test.
  raw_row_t et3_q;
  logic [N_PHI-1:0] sat3_q;
  logic [N_PHI-1:0] found;
  logic [N_PHI-1:0] keep3_q;

  for (genvar p = 0; p < N_PHI; p++) begin : g_net
    logic signed [NET_W-1:0] net;
    logic above_zero;

    assign net = signed'(NET_W'(sum2_q[p])) - signed'(NET_W'(pileup2_q[p]));
    assign above_zero = (net > 0);
    assign found[p] = ctl_q[2].valid && peak2_q[p] && above_zero;

    always_ff @(posedge clk_i) begin
      et3_q[p] <= RAW_ET_W'(net);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        keep3_q[p] <= 1'b0;
      end else begin
        keep3_q[p] <= found[p] && seed_row2_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sat3_q <= sat2_q;
  end

  // COMPACTION
  // Each slot takes the one candidate of its four phi. Should two appear,
  // the lower phi wins, and the assertions below flag it.
  cand_row_t cands_d;
  cand_row_t cands_q;

  for (genvar slot = 0; slot < N_SLOTS; slot++) begin : g_slot
    slot_bits_t keep;

    assign keep = keep3_q[slot*SLOT_SPAN+:SLOT_SPAN];

    always_comb begin
      cands_d[slot] = '0;
      for (int k = SLOT_SPAN - 1; k >= 0; k--) begin
        if (keep[k]) begin
          cands_d[slot].valid = 1'b1;
          cands_d[slot].sat   = sat3_q[slot*SLOT_SPAN+k];
          cands_d[slot].phi   = phi_t'(slot * SLOT_SPAN + k);
          cands_d[slot].et    = et3_q[slot*SLOT_SPAN+k];
        end
      end
    end

    `VY_ASSERT(a_one_candidate_per_slot, $onehot0(keep))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cands_q <= '0;
    end else begin
      cands_q <= cands_d;
    end
  end

  assign row_ctl_o = ctl_q[STAGES];
  assign cands_o   = cands_q;

  // ASSERTIONS
  logic [N_SLOTS-1:0] slot_valid;

  for (genvar slot = 0; slot < N_SLOTS; slot++) begin : g_slot_valid
    assign slot_valid[slot] = cands_q[slot].valid;
  end

`ifdef VY_ASSERTIONS_ON
  // Clocks since reset, so that the deep $past below starts after it.
  localparam int unsigned SETTLED_W = $clog2(WINDOW_LAT + 1);
  localparam logic [SETTLED_W-1:0] SETTLED = SETTLED_W'(WINDOW_LAT);
  logic [SETTLED_W-1:0] settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else if (settled_q != SETTLED) begin
      settled_q <= settled_q + 1'b1;
    end
  end

  logic settled;
  logic settled_row;

  assign settled = (settled_q == SETTLED);
  assign settled_row = settled && win_ctl_i.valid;

  // Both checks look back over the whole window latency on purpose.
  /* verilator lint_off TICKCOUNT */
  `VY_ASSERT(a_window_valid, settled |-> (win_ctl_i.valid == $past(row_ctl_i.valid, WINDOW_LAT)))
  `VY_ASSERT(a_window_row, settled_row |-> (win_ctl_i.row == $past(row_ctl_i.row, WINDOW_LAT)))
  /* verilator lint_on TICKCOUNT */
`endif
  `VY_ASSERT(a_candidates_in_rows, (slot_valid != '0) |-> row_ctl_o.valid)
`ifdef VY_ASSERTIONS_ON
  logic out_in_seed_rows;

  assign out_in_seed_rows = (row_ctl_o.row >= seed_row_min_i[row_ctl_o.tag.bank]) &&
      (row_ctl_o.row <= seed_row_max_i[row_ctl_o.tag.bank]);

  `VY_ASSERT(a_candidates_in_seed_rows, (slot_valid != '0) |-> out_in_seed_rows)
`endif
  `VY_ASSERT_KNOWN(a_cands_known, cands_q)

  // RHO MODE COVERS
`ifdef VY_ASSERTIONS_ON
  logic rho2_q;
  logic rho3_q;
  logic [N_PHI-1:0] term_above_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rho2_q <= 1'b0;
      rho3_q <= 1'b0;
    end else begin
      rho2_q <= rho_mode_i;
      rho3_q <= rho2_q;
    end
  end

  for (genvar p = 0; p < N_PHI; p++) begin : g_term_above_sum
    assign term_above_sum[p] = peak2_q[p] && (sum2_q[p] < pileup2_q[p]);
  end

  `VY_ASSERT(a_rho_mode_on_rows, rho_mode_i |-> ctl_q[1].valid)
  `VY_COVER(c_rho_jet, rho3_q && (keep3_q != '0))
  `VY_COVER(c_rho_term_above_sum, rho2_q && ctl_q[2].valid && (term_above_sum != '0))
`endif

endmodule
