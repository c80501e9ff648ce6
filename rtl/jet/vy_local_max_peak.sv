// Tower local-maximum test over the 9x9 neighbourhood, with the seed cut.
`include "vy_assert.svh"

module vy_local_max_peak
  import vy_pkg::*;
#(
    parameter int unsigned LATENCY = 12
) (
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input tower_et_t [1:0] seed_threshold_i,
    input logic row_valid_i,
    input row_t row_i,
    input logic row_bank_i,
    input tower_et_t [N_PHI-1:0] row_et_i,

    output logic [N_PHI-1:0] peak_o
);

  localparam int unsigned HALF = 4;  // neighbours on each side, in rows and in phi
  localparam int unsigned BELOW_WAIT = HALF + 1;  // clocks from the early test to the below test
  localparam int unsigned TEST_LAT = BELOW_WAIT + 2;  // clocks from an input row to its result
  localparam int unsigned HOLD = LATENCY - TEST_LAT;

  typedef tower_et_t [N_PHI-1:0] et_row_t;

  function automatic tower_et_t et_max(input tower_et_t a, input tower_et_t b);
    return (a > b) ? a : b;
  endfunction

  // INPUT
  // Rows are taken from the first row 0 after reset, so an event cut by reset
  // gives no maxima.
  logic live_q;
  logic admit;
  logic e_valid_q;
  row_t e_row_q;
  logic e_bank_q;
  et_row_t e_q;

  assign admit = row_valid_i && (live_q || (row_i == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q    <= 1'b0;
      e_valid_q <= 1'b0;
      e_row_q   <= '0;
      e_bank_q  <= 1'b0;
    end else begin
      live_q    <= live_q || admit;
      e_valid_q <= admit;
      e_row_q   <= row_i;
      e_bank_q  <= row_bank_i;
    end
  end

  // Clocks without a row enter as zero, which closes the rows below the last row.
  always_ff @(posedge clk_i) begin
    e_q <= admit ? row_et_i : '0;
  end

  // ROW MAXIMA
  // Pair maxima are shared by the four-phi maxima on either side. The
  // nine-phi maximum picks one of left, centre and right from three compares
  // made side by side, two of which the early test also uses.
  et_row_t pair_max;
  et_row_t left_max;
  et_row_t right_max;
  logic [N_PHI-1:0] above_left;
  logic [N_PHI-1:0] above_right;
  logic [N_PHI-1:0] left_wins;
  et_row_t row_max;

  for (genvar p = 0; p < N_PHI; p++) begin : g_row_max
    localparam int unsigned NEXT = (p + 1) % N_PHI;
    localparam int unsigned L4 = (p + N_PHI - 4) % N_PHI;
    localparam int unsigned L2 = (p + N_PHI - 2) % N_PHI;
    localparam int unsigned R1 = (p + 1) % N_PHI;
    localparam int unsigned R3 = (p + 3) % N_PHI;

    assign pair_max[p]    = et_max(e_q[p], e_q[NEXT]);
    assign left_max[p]    = et_max(pair_max[L4], pair_max[L2]);
    assign right_max[p]   = et_max(pair_max[R1], pair_max[R3]);
    assign above_left[p]  = (e_q[p] > left_max[p]);
    assign above_right[p] = (e_q[p] >= right_max[p]);
    assign left_wins[p]   = (left_max[p] >= right_max[p]);

    always_comb begin
      if (above_left[p] && above_right[p]) begin
        row_max[p] = e_q[p];
      end else if (left_wins[p]) begin
        row_max[p] = left_max[p];
      end else begin
        row_max[p] = right_max[p];
      end
    end
  end

  // ROW MAXIMA OF THE FOUR ROWS BEFORE
  et_row_t [HALF-1:0] row_max_q;  // rows x-1 to x-4 for the row x in e_q

  always_ff @(posedge clk_i) begin
    row_max_q[0] <= row_max;
    for (int back = 1; back < HALF; back++) begin
      row_max_q[back] <= row_max_q[back-1];
    end
  end

  // Rows before row 0 of the row in e_q do not exist.
  logic [HALF-1:0] row_exists;

  for (genvar back = 0; back < HALF; back++) begin : g_exists
    assign row_exists[back] = !e_valid_q || (e_row_q > row_t'(back));
  end

  // The same four rows are the rows above the centre in e_q and the rows
  // below the centre five rows earlier.
  et_row_t block_max;

  for (genvar p = 0; p < N_PHI; p++) begin : g_block
    tower_et_t [HALF-1:0] masked;

    for (genvar back = 0; back < HALF; back++) begin : g_mask
      assign masked[back] = row_exists[back] ? row_max_q[back][p] : '0;
    end
    assign block_max[p] = et_max(et_max(masked[0], masked[1]), et_max(masked[2], masked[3]));
  end

  // ROW AND ABOVE TESTS
  tower_et_t seed_threshold;
  logic [N_PHI-1:0] early_pass;
  logic [N_PHI-1:0] seed_pass;

  assign seed_threshold = seed_threshold_i[e_bank_q];

  for (genvar p = 0; p < N_PHI; p++) begin : g_early
    assign early_pass[p] = above_left[p] && above_right[p] && (e_q[p] > block_max[p]);
    assign seed_pass[p]  = (e_q[p] >= seed_threshold);
  end

  // CENTRE HOLD UNTIL ITS ROWS BELOW
  et_row_t [BELOW_WAIT-1:0] centre_et_q;
  logic [BELOW_WAIT-1:0][N_PHI-1:0] early_q;
  logic [BELOW_WAIT-1:0][N_PHI-1:0] seed_q;

  always_ff @(posedge clk_i) begin
    centre_et_q[0] <= e_q;
    for (int stage = 1; stage < BELOW_WAIT; stage++) begin
      centre_et_q[stage] <= centre_et_q[stage-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_q <= '0;
      seed_q  <= '0;
    end else begin
      early_q[0] <= early_pass;
      seed_q[0]  <= seed_pass;
      for (int stage = 1; stage < BELOW_WAIT; stage++) begin
        early_q[stage] <= early_q[stage-1];
        seed_q[stage]  <= seed_q[stage-1];
      end
    end
  end

  // BELOW TEST
  logic [N_PHI-1:0] local_max;
  logic [N_PHI-1:0] peak;

  for (genvar p = 0; p < N_PHI; p++) begin : g_below
    assign local_max[p] = early_q[BELOW_WAIT-1][p] &&
        (centre_et_q[BELOW_WAIT-1][p] >= block_max[p]);
    assign peak[p] = local_max[p] && seed_q[BELOW_WAIT-1][p];
  end

  // ALIGNMENT WITH THE WINDOW ROWS
  logic [HOLD:0][N_PHI-1:0] peak_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_q <= '0;
    end else begin
      peak_q[0] <= peak;
      for (int stage = 1; stage <= HOLD; stage++) begin
        peak_q[stage] <= peak_q[stage-1];
      end
    end
  end

  assign peak_o = peak_q[HOLD];

  // ASSERTIONS
  `VY_ASSERT_INIT(a_latency_fits, LATENCY >= TEST_LAT)
  `VY_ASSERT_KNOWN(a_valid_known, row_valid_i)

  for (genvar p = 0; p < N_PHI; p++) begin : g_row_max_check
    `VY_ASSERT(a_row_max_of_three, row_max[p] == et_max(et_max(left_max[p], e_q[p]), right_max[p]))
  end

  // Two maxima of one row are at least five phi apart, so a slot of four
  // phi never holds two.
  for (genvar p = 0; p < N_PHI; p++) begin : g_spacing
    logic [HALF-1:0] next_max;

    for (genvar step = 1; step <= HALF; step++) begin : g_step
      assign next_max[step-1] = local_max[(p+step)%N_PHI];
    end

    `VY_ASSERT(a_maxima_apart, local_max[p] |-> (next_max == '0))
  end

  for (genvar slot = 0; slot < N_SLOTS; slot++) begin : g_slot
    `VY_ASSERT(a_one_max_per_slot, $onehot0(local_max[slot*SLOT_SPAN+:SLOT_SPAN]))
  end

endmodule
