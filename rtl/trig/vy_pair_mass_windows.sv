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

  localparam int unsigned MAX_L1 = (N_PAIRS + 3) / 4;  // 17
  localparam int unsigned MAX_L2 = (MAX_L1 + 3) / 4;  // 5
  localparam int unsigned PAD_L1 = 4 * MAX_L1 - N_PAIRS;
  localparam int unsigned PAD_L2 = 4 * MAX_L2 - MAX_L1;

  function automatic m2_code_t max2(input m2_code_t a, input m2_code_t b);
    return (a > b) ? a : b;
  endfunction

  // Maximum of four by six compares in parallel and a one-hot select, about
  // half the delay of two levels of max2.
  function automatic m2_code_t max4(input m2_code_t [3:0] codes);
    logic ab;
    logic ac;
    logic ad;
    logic bc;
    logic bd;
    logic cd;
    logic [3:0] pick;
    m2_code_t result;
    ab = codes[0] >= codes[1];
    ac = codes[0] >= codes[2];
    ad = codes[0] >= codes[3];
    bc = codes[1] >= codes[2];
    bd = codes[1] >= codes[3];
    cd = codes[2] >= codes[3];
    pick[0] = ab && ac && ad;
    pick[1] = !ab && bc && bd;
    pick[2] = !ac && !bc && cd;
    pick[3] = !ad && !bd && !cd;
    result = '0;
    for (int k = 0; k < 4; k++) begin
      result = result | (codes[k] & {M2_W{pick[k]}});
    end
    return result;
  endfunction

  // STAGE 1: WINDOW HITS AND FIRST MAXIMUM LEVEL
  logic     [N_WINDOWS-1:0][N_PAIRS-1:0] hit;
  m2_code_t [ 4*MAX_L1-1:0]              codes_padded;
  m2_code_t [   MAX_L1-1:0]              max_level1;
  logic     [N_WINDOWS-1:0][N_PAIRS-1:0] hit_q;
  m2_code_t [   MAX_L1-1:0]              max_level1_q;

  always_comb begin
    for (int w = 0; w < N_WINDOWS; w++) begin
      for (int p = 0; p < N_PAIRS; p++) begin
        hit[w][p] = valid_i[p] &&
                    (code_i[p] >= window_i[w].m2_low) && (code_i[p] <= window_i[w].m2_high) &&
                    (deta_i[p] >= window_i[w].deta_low) && (deta_i[p] <= window_i[w].deta_high);
      end
    end
  end

  assign codes_padded = {(PAD_L1 * M2_W)'(0), code_i};

  always_comb begin
    for (int i = 0; i < MAX_L1; i++) begin
      max_level1[i] = max4(codes_padded[4*i+:4]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q <= '0;
    end else begin
      hit_q <= hit;
    end
  end

  always_ff @(posedge clk_i) begin
    max_level1_q <= max_level1;
  end

  // STAGE 2: COUNTS AND SECOND MAXIMUM LEVEL
  logic     [N_WINDOWS-1:0][WIN_COUNT_W-1:0] count;
  m2_code_t [ 4*MAX_L2-1:0]                  level1_padded;
  m2_code_t [   MAX_L2-1:0]                  max_level2;
  logic     [N_WINDOWS-1:0][WIN_COUNT_W-1:0] count_q;
  m2_code_t [   MAX_L2-1:0]                  max_level2_q;

  for (genvar w = 0; w < N_WINDOWS; w++) begin : g_count
    vy_popcount #(
        .WIDTH  (N_PAIRS),
        .COUNT_W(WIN_COUNT_W)
    ) u_count (
        .bits_i (hit_q[w]),
        .count_o(count[w])
    );
  end

  assign level1_padded = {(PAD_L2 * M2_W)'(0), max_level1_q};

  always_comb begin
    for (int i = 0; i < MAX_L2; i++) begin
      max_level2[i] = max4(level1_padded[4*i+:4]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count;
    end
  end

  always_ff @(posedge clk_i) begin
    max_level2_q <= max_level2;
  end

  // STAGE 3: LAST MAXIMUM LEVEL
  assign win_count_o = count_q;
  assign max_code_o  = max2(max4(max_level2_q[3:0]), max_level2_q[4]);

  // ASSERTIONS
  `VY_ASSERT_INIT(a_max_tree_size, MAX_L1 == 17 && MAX_L2 == 5)

  for (genvar w = 0; w < N_WINDOWS; w++) begin : g_count_check
    `VY_ASSERT(a_count_bounded, count[w] <= WIN_COUNT_W'(N_PAIRS))
  end

endmodule
