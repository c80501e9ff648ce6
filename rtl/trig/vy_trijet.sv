// Trijet codes of the first six jets, their window counts and the largest code.
`include "vy_assert.svh"

module vy_trijet
  import vy_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which Verilator sees as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input trijet_settings_t [1:0] settings_i,

    input logic       list_valid_i,
    input event_tag_t list_tag_i,
    // Only the first jets and the pairs among them are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input jet_list_t  list_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic        pairs_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input pair_codes_t pairs_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic       trijets_valid_o,
    output event_tag_t trijets_tag_o,
    output trijets_t   trijets_o,

    output logic     max_valid_o,
    output m2_code_t max_code_o
);

  localparam int unsigned SUM_STAGES = 2;
  localparam int unsigned OUT_STAGES = LAT_TRIJET + LAT_TRIJET_MAX;
  localparam int unsigned N_TRIJET_PAIRS = N_TRIJET_JETS * (N_TRIJET_JETS - 1) / 2;  // 15

  // Pair number of jets (i, j) with i < j among the first jets of a list
  function automatic int unsigned pair_index(input int unsigned i, input int unsigned j,
                                             input int unsigned jets);
    return i * jets - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  // Triplet number of jets (i, j, k) with i < j < k, in lexicographic order
  function automatic int unsigned triplet_index(input int unsigned i, input int unsigned j,
                                                input int unsigned k);
    int unsigned count;
    count = 0;
    for (int unsigned a = 0; a < N_TRIJET_JETS; a++) begin
      for (int unsigned b = a + 1; b < N_TRIJET_JETS; b++) begin
        for (int unsigned c = b + 1; c < N_TRIJET_JETS; c++) begin
          if (a < i || (a == i && (b < j || (b == j && c < k)))) count++;
        end
      end
    end
    return count;
  endfunction

  // LIST CAPTURE
  // The ET of each jet is compared with every window minimum here, in the
  // bank of the event, once for all the triplets it is in.
  event_tag_t                                           tag_q;
  logic       [   N_TRIJET_JETS-1:0]                    jet_valid_q;
  logic       [N_TRIJET_WINDOWS-1:0][N_TRIJET_JETS-1:0] et_pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q       <= '0;
      jet_valid_q <= '0;
      et_pass_q   <= '0;
    end else if (list_valid_i) begin
      tag_q <= list_tag_i;
      for (int j = 0; j < N_TRIJET_JETS; j++) begin
        jet_valid_q[j] <= list_i[j].valid;
        for (int t = 0; t < N_TRIJET_WINDOWS; t++) begin
          et_pass_q[t][j] <= list_i[j].et >= settings_i[list_tag_i.bank].trijet_window[t].et_min;
        end
      end
    end
  end

  // STAGE STROBES
  // stage_valid_q[k] is the pair clock delayed by k.
  logic [OUT_STAGES:1] stage_valid_q;

  vy_delay #(
      .WIDTH(1),
      .DEPTH(OUT_STAGES)
  ) u_valid_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(pairs_valid_i),
      .taps_o(stage_valid_q)
  );

  // PAIR DETA CUTS
  trijet_window_cfg_t [N_TRIJET_WINDOWS-1:0] window;
  logic [N_TRIJET_WINDOWS-1:0][N_TRIJET_PAIRS-1:0] deta_pass;

  assign window = settings_i[tag_q.bank].trijet_window;

  for (genvar i = 0; i < N_TRIJET_JETS - 1; i++) begin : g_pair_first
    for (genvar j = i + 1; j < N_TRIJET_JETS; j++) begin : g_pair_second
      localparam int unsigned P = pair_index(i, j, N_JETS);
      localparam int unsigned Q = pair_index(i, j, N_TRIJET_JETS);

      for (genvar t = 0; t < N_TRIJET_WINDOWS; t++) begin : g_window
        assign deta_pass[t][Q] = pairs_i.deta[P] <= window[t].deta_max;
      end

      `VY_ASSERT(a_pair_valid_of_jets,
                 pairs_valid_i |-> pairs_i.valid[P] == (jet_valid_q[i] && jet_valid_q[j]))
    end
  end

  // TRIPLETS
  // Each sum takes stages 1 and 2. A triplet is selected by a window when it
  // is valid and passes the ET and dEta cuts; the selection is taken in the
  // pair clock and held for the window compare of stage 3.
  logic     [      N_TRIPLETS-1:0]                 triplet_valid;
  logic     [      N_TRIPLETS-1:0]                 pair_saturated;  // for the checks only
  m2_code_t [      N_TRIPLETS-1:0]                 sum_code;
  logic     [N_TRIJET_WINDOWS-1:0][N_TRIPLETS-1:0] select;
  logic     [N_TRIJET_WINDOWS-1:0][N_TRIPLETS-1:0] select_q;

  for (genvar i = 0; i < N_TRIJET_JETS - 2; i++) begin : g_first
    for (genvar j = i + 1; j < N_TRIJET_JETS - 1; j++) begin : g_second
      for (genvar k = j + 1; k < N_TRIJET_JETS; k++) begin : g_third
        localparam int unsigned T = triplet_index(i, j, k);
        localparam int unsigned PAIR_IJ = pair_index(i, j, N_JETS);
        localparam int unsigned PAIR_IK = pair_index(i, k, N_JETS);
        localparam int unsigned PAIR_JK = pair_index(j, k, N_JETS);
        localparam int unsigned LOCAL_IJ = pair_index(i, j, N_TRIJET_JETS);
        localparam int unsigned LOCAL_IK = pair_index(i, k, N_TRIJET_JETS);
        localparam int unsigned LOCAL_JK = pair_index(j, k, N_TRIJET_JETS);

        assign triplet_valid[T] = jet_valid_q[i] && jet_valid_q[j] && jet_valid_q[k];

        vy_trijet_sum u_sum (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .valid_i(pairs_valid_i && triplet_valid[T]),
            .code_i ({pairs_i.code[PAIR_JK], pairs_i.code[PAIR_IK], pairs_i.code[PAIR_IJ]}),
            .code_o (sum_code[T])
        );

        for (genvar t = 0; t < N_TRIJET_WINDOWS; t++) begin : g_window
          assign select[t][T] = triplet_valid[T] &&
              et_pass_q[t][i] && et_pass_q[t][j] && et_pass_q[t][k] &&
              deta_pass[t][LOCAL_IJ] && deta_pass[t][LOCAL_IK] && deta_pass[t][LOCAL_JK];
        end

        assign pair_saturated[T] = (pairs_i.code[PAIR_IJ] == M2_SATURATED) ||
            (pairs_i.code[PAIR_IK] == M2_SATURATED) || (pairs_i.code[PAIR_JK] == M2_SATURATED);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
    end else if (pairs_valid_i) begin
      select_q <= select;
    end
  end

  // STAGE 3: WINDOW COUNTS
  logic [N_TRIJET_WINDOWS-1:0][N_TRIPLETS-1:0] hit;
  logic [N_TRIJET_WINDOWS-1:0][TRIJET_COUNT_W-1:0] count;

  always_comb begin
    for (int t = 0; t < N_TRIJET_WINDOWS; t++) begin
      for (int n = 0; n < N_TRIPLETS; n++) begin
        hit[t][n] = select_q[t][n] &&
                    (sum_code[n] >= window[t].m2_low) && (sum_code[n] <= window[t].m2_high);
      end
    end
  end

  for (genvar t = 0; t < N_TRIJET_WINDOWS; t++) begin : g_count
    vy_popcount #(
        .WIDTH  (N_TRIPLETS),
        .COUNT_W(TRIJET_COUNT_W)
    ) u_count (
        .bits_i (hit[t]),
        .count_o(count[t])
    );
  end

  // OUTPUT
  event_tag_t                                            trijets_tag_q;
  logic       [N_TRIJET_WINDOWS-1:0][TRIJET_COUNT_W-1:0] count_q;
  m2_code_t   [      N_TRIPLETS-1:0]                     code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trijets_tag_q <= '0;
      count_q       <= '0;
    end else if (stage_valid_q[SUM_STAGES]) begin
      trijets_tag_q <= tag_q;
      count_q       <= count;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[SUM_STAGES]) begin
      code_q <= sum_code;
    end
  end

  assign trijets_valid_o     = stage_valid_q[LAT_TRIJET];
  assign trijets_tag_o       = trijets_tag_q;
  assign trijets_o.code      = code_q;
  assign trijets_o.win_count = count_q;

  // LARGEST CODE
  vy_trijet_max u_max (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .code_i    (code_q),
      .load_i    (stage_valid_q[OUT_STAGES-1]),
      .max_code_o(max_code_o)
  );

  assign max_valid_o = stage_valid_q[OUT_STAGES];

  // ASSERTIONS
  logic [N_TRIPLETS-1:0] max_matches;

  always_comb begin
    for (int n = 0; n < N_TRIPLETS; n++) begin
      max_matches[n] = (max_code_o == trijets_o.code[n]);
    end
  end

  `VY_ASSERT_INIT(a_stages, SUM_STAGES + 1 == LAT_TRIJET && LAT_PAIR_CODES + LAT_TRIJET == LAT_PAIR)
  `VY_ASSERT_INIT(a_triplet_count, triplet_index(N_TRIJET_JETS - 3, N_TRIJET_JETS - 2,
                                                 N_TRIJET_JETS - 1) == N_TRIPLETS - 1)
  `VY_ASSERT(a_list_spacing, list_valid_i |=> !list_valid_i [* LAT_PAIR - 1])
  `VY_ASSERT(a_pairs_latency, list_valid_i |-> ##LAT_PAIR_CODES pairs_valid_i)
  `VY_ASSERT(a_trijets_latency, list_valid_i |-> ##LAT_PAIR trijets_valid_o)
  `VY_ASSERT(a_max_latency, trijets_valid_o |-> ##LAT_TRIJET_MAX max_valid_o)
  // These checks look back the whole pipeline depth on purpose.
  /* verilator lint_off TICKCOUNT */
  `VY_ASSERT(a_pairs_from_list, pairs_valid_i |-> $past(list_valid_i, LAT_PAIR_CODES))
  `VY_ASSERT(a_trijets_from_list, trijets_valid_o |-> $past(list_valid_i, LAT_PAIR))
  `VY_ASSERT(a_trijets_tag, trijets_valid_o |-> trijets_tag_o == $past(list_tag_i, LAT_PAIR))
  /* verilator lint_on TICKCOUNT */
  `VY_ASSERT(a_max_from_trijets, max_valid_o |-> $past(trijets_valid_o, LAT_TRIJET_MAX))
  `VY_ASSERT_KNOWN(a_trijets_known, trijets_valid_o ? {trijets_tag_o, trijets_o} : '0)
  `VY_ASSERT_KNOWN(a_max_known, max_valid_o ? max_code_o : '0)
  `VY_ASSERT(a_max_is_a_code, max_valid_o |-> max_code_o == '0 || max_matches != '0)

  for (genvar t = 0; t < N_TRIJET_WINDOWS; t++) begin : g_count_check
    `VY_ASSERT(a_count_bounded,
               trijets_valid_o |-> trijets_o.win_count[t] <= TRIJET_COUNT_W'(N_TRIPLETS))
  end

  for (genvar n = 0; n < N_TRIPLETS; n++) begin : g_code_check
    `VY_ASSERT(a_invalid_triplet_zero,
               trijets_valid_o && !triplet_valid[n] |-> trijets_o.code[n] == '0)
    `VY_ASSERT(a_max_covers_triplet, max_valid_o |-> max_code_o >= trijets_o.code[n])
    `VY_ASSERT(a_saturated_pair,
               trijets_valid_o && triplet_valid[n] && $past(
                   pair_saturated[n], LAT_TRIJET
               ) |-> trijets_o.code[n] == M2_SATURATED)
  end

endmodule
