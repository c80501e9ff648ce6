// Cover points of the trijet sums, windows and largest code.
`include "vy_assert.svh"

module vy_trijet_cover
  import vy_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        list_valid_i,
    // Only the first jets, their pairs and the outputs of an event are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input jet_list_t   list_i,
    input logic        pairs_valid_i,
    input pair_codes_t pairs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        trijets_valid_o,
    input trijets_t    trijets_o,
    input logic        max_valid_o,
    input m2_code_t    max_code_o
);

  localparam int unsigned LAST_JET = N_TRIJET_JETS - 1;
  localparam int unsigned EXP_LIMIT = (1 << M2_EXP_W) - 2;

  typedef logic [M2_EXP_W-1:0] exp_t;
  typedef logic [M2_MANT_W-1:0] mant_t;

  function automatic int unsigned pair_index(input int unsigned i, input int unsigned j);
    return i * N_JETS - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  // LIST OF THE EVENT
  logic [N_TRIJET_JETS-1:0] jet_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jet_valid_q <= '0;
    end else if (list_valid_i) begin
      for (int j = 0; j < N_TRIJET_JETS; j++) begin
        jet_valid_q[j] <= list_i[j].valid;
      end
    end
  end

  // SUM CASES
  // Taken from the pair codes of every valid triplet, by the rule of the
  // trijet code and not from the sum logic.
  logic [2:0] normalize_by;
  logic       term_dropped;
  logic       saturated;
  logic       overflow;

  always_comb begin
    m2_code_t [2:0] code;
    exp_t largest;
    int unsigned total;
    int unsigned shift;
    int unsigned exponent;
    int unsigned step;
    logic any_saturated;
    logic dropped;
    normalize_by = '0;
    term_dropped = 1'b0;
    saturated = 1'b0;
    overflow = 1'b0;
    for (int i = 0; i < N_TRIJET_JETS; i++) begin
      for (int j = i + 1; j < N_TRIJET_JETS; j++) begin
        for (int k = j + 1; k < N_TRIJET_JETS; k++) begin
          code[0] = pairs_i.code[pair_index(i, j)];
          code[1] = pairs_i.code[pair_index(i, k)];
          code[2] = pairs_i.code[pair_index(j, k)];
          largest = '0;
          any_saturated = 1'b0;
          for (int n = 0; n < 3; n++) begin
            if (code[n][M2_W-1-:M2_EXP_W] > largest) largest = code[n][M2_W-1-:M2_EXP_W];
            if (code[n] == M2_SATURATED) any_saturated = 1'b1;
          end
          total   = 0;
          dropped = 1'b0;
          for (int n = 0; n < 3; n++) begin
            shift = 32'(largest) - 32'(code[n][M2_W-1-:M2_EXP_W]);
            if (shift < M2_MANT_W) begin
              total = total + (32'(code[n][M2_MANT_W-1:0]) >> shift);
            end else if (code[n][M2_MANT_W-1:0] != '0) begin
              dropped = 1'b1;
            end
          end
          if (total >= (1 << (M2_MANT_W + 1))) begin
            step = 2;
          end else if (total >= (1 << M2_MANT_W)) begin
            step = 1;
          end else begin
            step = 0;
          end
          exponent = 32'(largest) + step;
          if (pairs_valid_i && jet_valid_q[i] && jet_valid_q[j] && jet_valid_q[k]) begin
            if (any_saturated) begin
              saturated = 1'b1;
            end else if (total != 0) begin
              if (exponent > EXP_LIMIT) overflow = 1'b1;
              else normalize_by[step] = 1'b1;
              if (dropped) term_dropped = 1'b1;
            end
          end
        end
      end
    end
  end

  `VY_COVER(c_trijet_normalize_by_0, normalize_by[0])
  `VY_COVER(c_trijet_normalize_by_1, normalize_by[1])
  `VY_COVER(c_trijet_normalize_by_2, normalize_by[2])
  `VY_COVER(c_trijet_term_dropped, term_dropped)
  `VY_COVER(c_trijet_saturated, saturated)
  `VY_COVER(c_trijet_exponent_overflow, overflow)

  // WINDOWS
  // Cover points inside a generate loop merge into one in the coverage data,
  // so every window has a line of its own.
  logic count_of_all;

  always_comb begin
    count_of_all = 1'b0;
    for (int t = 0; t < N_TRIJET_WINDOWS; t++) begin
      if (trijets_o.win_count[t] == TRIJET_COUNT_W'(N_TRIPLETS)) count_of_all = 1'b1;
    end
  end

  `VY_COVER(c_trijet_window0_counts, trijets_valid_o && trijets_o.win_count[0] != '0)
  `VY_COVER(c_trijet_window1_counts, trijets_valid_o && trijets_o.win_count[1] != '0)
  `VY_COVER(c_trijet_window2_counts, trijets_valid_o && trijets_o.win_count[2] != '0)
  `VY_COVER(c_trijet_window3_counts, trijets_valid_o && trijets_o.win_count[3] != '0)
  `VY_COVER(c_trijet_window_counts_all, trijets_valid_o && count_of_all)

  // EVENTS
  // A list with one or two of the first jets has pairs but no triplet.
  logic [$clog2(N_TRIJET_JETS+1)-1:0] jets_valid;

  assign jets_valid = $countones(jet_valid_q);

  `VY_COVER(c_trijet_under_three_jets, trijets_valid_o && jets_valid != '0 && jets_valid < 3)

  // The largest code comes from a triplet of the last jet when it is above
  // every code of the triplets without it.
  logic above_others;

  always_comb begin
    int unsigned n;
    above_others = (max_code_o != '0);
    n = 0;
    for (int i = 0; i < N_TRIJET_JETS; i++) begin
      for (int j = i + 1; j < N_TRIJET_JETS; j++) begin
        for (int k = j + 1; k < N_TRIJET_JETS; k++) begin
          if (k != LAST_JET && trijets_o.code[n] >= max_code_o) above_others = 1'b0;
          n++;
        end
      end
    end
  end

  `VY_COVER(c_trijet_max_of_last_jet, max_valid_o && above_others)

endmodule

bind vy_trijet vy_trijet_cover u_cover (.*);
