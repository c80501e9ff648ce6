// Mass-window pair counts and the maximum code over all pairs.
`include "vy_assert.svh"

module vy_pair_mass_windows
  import vy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input window_cfg_t [N_WINDOWS-1:0] window_i,

    input logic     [N_PAIRS-1:0]             valid_i,
    input logic     [N_PAIRS-1:0][DETA_W-1:0] deta_i,
    input m2_code_t [N_PAIRS-1:0]             code_i,

    output logic     [N_WINDOWS-1:0][WIN_COUNT_W-1:0] win_count_o,
    output m2_code_t                                  max_code_o
);

  localparam int unsigned GROUP_SIZE = 6;
  localparam int unsigned N_GROUPS = N_PAIRS / GROUP_SIZE;  // 11, padded to 12
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_SIZE + 1);
  localparam int unsigned MAX_L1 = N_PAIRS / 2;  // 33
  localparam int unsigned MAX_L2 = (MAX_L1 + 1) / 2;  // 17
  localparam int unsigned MAX_L3 = (MAX_L2 + 1) / 2;  // 9
  localparam int unsigned MAX_L4 = (MAX_L3 + 1) / 2;  // 5
  localparam int unsigned MAX_L5 = (MAX_L4 + 1) / 2;  // 3

  typedef logic [N_GROUPS:0][GROUP_COUNT_W-1:0] group_counts_t;

  function automatic m2_code_t max2(input m2_code_t a, input m2_code_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [WIN_COUNT_W-1:0] sum_groups(input group_counts_t counts);
    logic [5:0][  GROUP_COUNT_W:0] level1;
    logic [2:0][GROUP_COUNT_W+1:0] level2;
    for (int i = 0; i < 6; i++) begin
      level1[i] = (GROUP_COUNT_W + 1)'(counts[2*i]) + (GROUP_COUNT_W + 1)'(counts[2*i+1]);
    end
    for (int i = 0; i < 3; i++) begin
      level2[i] = (GROUP_COUNT_W + 2)'(level1[2*i]) + (GROUP_COUNT_W + 2)'(level1[2*i+1]);
    end
    return WIN_COUNT_W'(level2[0]) + WIN_COUNT_W'(level2[1]) + WIN_COUNT_W'(level2[2]);
  endfunction

  // STAGE 1: WINDOW HITS AND FIRST MAXIMUM LEVELS
  logic     [N_WINDOWS-1:0][N_PAIRS-1:0] hit;
  m2_code_t [     MAX_L1:0]              max_level1;  // zero pad on top
  m2_code_t [   MAX_L2-1:0]              max_level2;
  logic     [N_WINDOWS-1:0][N_PAIRS-1:0] hit_q;
  m2_code_t [   MAX_L2-1:0]              max_level2_q;

  always_comb begin
    for (int w = 0; w < N_WINDOWS; w++) begin
      for (int p = 0; p < N_PAIRS; p++) begin
        hit[w][p] = valid_i[p] &&
                    (code_i[p] >= window_i[w].m2_low) && (code_i[p] <= window_i[w].m2_high) &&
                    (deta_i[p] >= window_i[w].deta_low) && (deta_i[p] <= window_i[w].deta_high);
      end
    end
  end

  always_comb begin
    max_level1[MAX_L1] = '0;
    for (int i = 0; i < MAX_L1; i++) begin
      max_level1[i] = max2(code_i[2*i], code_i[2*i+1]);
    end
    for (int i = 0; i < MAX_L2; i++) begin
      max_level2[i] = max2(max_level1[2*i], max_level1[2*i+1]);
    end
  end

  always_ff @(posedge clk_i) begin
    hit_q        <= hit;
    max_level2_q <= max_level2;
  end

  // STAGE 2: COUNTS AND MORE MAXIMUM LEVELS
  group_counts_t [N_WINDOWS-1:0]                  group_count;
  logic          [N_WINDOWS-1:0][WIN_COUNT_W-1:0] count;
  m2_code_t      [     MAX_L2:0]                  max_level2_padded;
  m2_code_t      [     MAX_L3:0]                  max_level3;  // zero pad on top
  m2_code_t      [     MAX_L4:0]                  max_level4;  // zero pad on top
  m2_code_t      [   MAX_L5-1:0]                  max_level5;
  logic          [N_WINDOWS-1:0][WIN_COUNT_W-1:0] count_q;
  m2_code_t      [   MAX_L5-1:0]                  max_level5_q;

  always_comb begin
    for (int w = 0; w < N_WINDOWS; w++) begin
      group_count[w] = '0;
      for (int g = 0; g < N_GROUPS; g++) begin
        for (int b = 0; b < GROUP_SIZE; b++) begin
          group_count[w][g] = group_count[w][g] + GROUP_COUNT_W'(hit_q[w][g*GROUP_SIZE+b]);
        end
      end
      count[w] = sum_groups(group_count[w]);
    end
  end

  assign max_level2_padded = {M2_W'(0), max_level2_q};

  always_comb begin
    max_level3[MAX_L3] = '0;
    for (int i = 0; i < MAX_L3; i++) begin
      max_level3[i] = max2(max_level2_padded[2*i], max_level2_padded[2*i+1]);
    end
    max_level4[MAX_L4] = '0;
    for (int i = 0; i < MAX_L4; i++) begin
      max_level4[i] = max2(max_level3[2*i], max_level3[2*i+1]);
    end
    for (int i = 0; i < MAX_L5; i++) begin
      max_level5[i] = max2(max_level4[2*i], max_level4[2*i+1]);
    end
  end

  always_ff @(posedge clk_i) begin
    count_q      <= count;
    max_level5_q <= max_level5;
  end

  // STAGE 3: LAST MAXIMUM LEVELS
  assign win_count_o = count_q;
  assign max_code_o  = max2(max2(max_level5_q[0], max_level5_q[1]), max_level5_q[2]);

  // ASSERTIONS
  // The hit registers have no reset and hold X until the first codes arrive.
  for (genvar w = 0; w < N_WINDOWS; w++) begin : g_count_check
    `VY_ASSERT(a_count_bounded, !$isunknown(hit_q[w]) |-> count[w] <= WIN_COUNT_W'(N_PAIRS))
  end

endmodule
