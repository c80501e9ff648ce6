// Carry-save reduction of unsigned rows to one sum and one carry row.
`include "vy_assert.svh"

module vy_csa_tree #(
    parameter int unsigned ROWS  = 16,
    parameter int unsigned WIDTH = 32
) (
    input  logic [ ROWS-1:0][WIDTH-1:0] rows_i,
    output logic [WIDTH-1:0]            sum_o,
    output logic [WIDTH-1:0]            carry_o
);

  // Every level takes the rows in groups of three from row 0 up, and the one
  // or two rows left over pass down unchanged behind the group outputs.
  function automatic int unsigned rows_at(input int unsigned level);
    int unsigned count;
    count = ROWS;
    for (int unsigned l = 0; l < level; l++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned level_count();
    int unsigned count;
    int unsigned levels;
    count  = ROWS;
    levels = 0;
    while (count > 2) begin
      count  = 2 * (count / 3) + count % 3;
      levels = levels + 1;
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = level_count();

  // LEVELS
  // Rows past the count of a level are tied to zero and never read.
  logic [LEVELS:0][ROWS-1:0][WIDTH-1:0] row;

  assign row[0] = rows_i;

  for (genvar l = 1; l <= LEVELS; l++) begin : g_level
    localparam int unsigned GROUPS = rows_at(l - 1) / 3;
    localparam int unsigned LEFT = rows_at(l - 1) % 3;

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic [WIDTH-1:0] a;
      logic [WIDTH-1:0] b;
      logic [WIDTH-1:0] c;

      assign a = row[l-1][3*g];
      assign b = row[l-1][3*g+1];
      assign c = row[l-1][3*g+2];
      assign row[l][2*g] = a ^ b ^ c;
      assign row[l][2*g+1] = (a & b | a & c | b & c) << 1;
    end

    for (genvar k = 0; k < LEFT; k++) begin : g_pass
      assign row[l][2*GROUPS+k] = row[l-1][3*GROUPS+k];
    end

    for (genvar k = 2 * GROUPS + LEFT; k < ROWS; k++) begin : g_unused
      assign row[l][k] = '0;
    end
  end

  assign sum_o   = row[LEVELS][0];
  assign carry_o = row[LEVELS][1];

  // ASSERTIONS
  `VY_ASSERT_INIT(a_rows_to_reduce, ROWS >= 3)

endmodule
