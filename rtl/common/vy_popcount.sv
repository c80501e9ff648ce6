// Number of set bits of a vector, as a balanced adder tree.
`include "vy_assert.svh"

module vy_popcount #(
    parameter int unsigned WIDTH   = 18,
    parameter int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic [  WIDTH-1:0] bits_i,
    output logic [COUNT_W-1:0] count_o
);

  // Full adders take the bits three at a time, then each level adds the
  // counts in pairs, and an odd count passes down unchanged.
  localparam int unsigned GROUPS = (WIDTH + 2) / 3;
  localparam int unsigned PADDED_W = 3 * GROUPS;

  function automatic int unsigned counts_at(input int unsigned level);
    int unsigned count;
    count = GROUPS;
    for (int unsigned l = 0; l < level; l++) begin
      count = (count + 1) / 2;
    end
    return count;
  endfunction

  function automatic int unsigned level_count();
    int unsigned count;
    int unsigned levels;
    count  = GROUPS;
    levels = 0;
    while (count > 1) begin
      count  = (count + 1) / 2;
      levels = levels + 1;
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = level_count();

  // FULL ADDERS
  // Counts past the number of a level are tied to zero and never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LEVELS:0][GROUPS-1:0][COUNT_W-1:0] part;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PADDED_W-1:0] padded;

  assign padded = PADDED_W'(bits_i);

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    assign part[0][g] = COUNT_W'(padded[3*g]) + COUNT_W'(padded[3*g+1]) + COUNT_W'(padded[3*g+2]);
  end

  // ADDER LEVELS
  // A count of level l fits in l + 2 bits, so each add is only that wide.
  for (genvar l = 1; l <= LEVELS; l++) begin : g_level
    localparam int unsigned PAIRS = counts_at(l - 1) / 2;
    localparam int unsigned LEFT = counts_at(l - 1) % 2;
    localparam int unsigned IN_W = (l + 1 < COUNT_W) ? l + 1 : COUNT_W;

    for (genvar k = 0; k < PAIRS; k++) begin : g_pair
      assign part[l][k] = COUNT_W'({1'b0, part[l-1][2*k][IN_W-1:0]} +
          {1'b0, part[l-1][2*k+1][IN_W-1:0]});
    end

    for (genvar k = 0; k < LEFT; k++) begin : g_pass
      assign part[l][PAIRS+k] = part[l-1][2*PAIRS+k];
    end

    for (genvar k = PAIRS + LEFT; k < GROUPS; k++) begin : g_unused
      assign part[l][k] = '0;
    end
  end

  assign count_o = part[LEVELS][0];

  // ASSERTIONS
  `VY_ASSERT_INIT(a_count_fits, COUNT_W >= $clog2(WIDTH + 1))

endmodule
