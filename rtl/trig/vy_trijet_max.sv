// Largest of the trijet codes, over two clocks.
`include "vy_assert.svh"

module vy_trijet_max
  import vy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input m2_code_t [N_TRIPLETS-1:0] code_i,  // held for both stages
    input logic                      load_i,

    output m2_code_t max_code_o
);

  localparam int unsigned GROUP = 4;
  localparam int unsigned N_GROUPS = (N_TRIPLETS + GROUP - 1) / GROUP;  // 5
  localparam int unsigned LAST_W = N_GROUPS;

  // Largest of the first count codes by all pair compares in parallel and a
  // one-hot select, the first of equals winning

  function automatic m2_code_t largest_of(input m2_code_t [LAST_W-1:0] codes,
                                          input int unsigned count);
    logic [LAST_W-1:0] pick;
    m2_code_t result;
    result = '0;
    for (int a = 0; a < LAST_W; a++) begin
      pick[a] = (a < count);
      for (int b = 0; b < LAST_W; b++) begin
        if (b < a && b < count) pick[a] = pick[a] && (codes[a] > codes[b]);
        if (b > a && b < count) pick[a] = pick[a] && (codes[a] >= codes[b]);
      end
      result = result | (codes[a] & {M2_W{pick[a]}});
    end
    return result;
  endfunction

  // STAGE 1: GROUPS OF FOUR
  m2_code_t [N_GROUPS-1:0] group_max;
  m2_code_t [N_GROUPS-1:0] group_max_q;

  always_comb begin
    m2_code_t [LAST_W-1:0] group;
    for (int g = 0; g < N_GROUPS; g++) begin
      group = '0;
      group[GROUP-1:0] = code_i[GROUP*g+:GROUP];
      group_max[g] = largest_of(group, GROUP);
    end
  end

  always_ff @(posedge clk_i) begin
    group_max_q <= group_max;
  end

  // STAGE 2: LAST LEVEL
  m2_code_t largest;
  m2_code_t max_code_q;

  assign largest = largest_of(group_max_q, N_GROUPS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_code_q <= '0;
    end else if (load_i) begin
      max_code_q <= largest;
    end
  end

  assign max_code_o = max_code_q;

  // ASSERTIONS
  `VY_ASSERT_INIT(a_five_groups, N_GROUPS == GROUP + 1 && GROUP * N_GROUPS == N_TRIPLETS)

endmodule
