// Cover points of the pair masses and the mass windows.
`include "vy_assert.svh"

module vy_pair_mass_cover
  import vy_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input mass_settings_t [1:0] settings_i,
    input logic                 list_valid_i,
    input jet_list_t            list_i,
    input logic                 masses_valid_o,
    // Only the bank of the tag and the pair fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input event_tag_t           masses_tag_o,
    input masses_t              masses_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Largest dEta of any pair, and of two central jets
  localparam logic [DETA_W-1:0] DETA_LARGEST = DETA_W'(DETA_MAX);
  localparam logic [DETA_W-1:0] DETA_CENTRAL_MAX = DETA_W'(ROW_CENTRAL_LAST - ROW_CENTRAL_FIRST);

  // A pair with code 0 is empty or has no mass, and counts for no limit.
  logic overflow_at_max_deta;

  always_comb begin
    overflow_at_max_deta = 1'b0;
    for (int k = 0; k < N_PAIRS; k++) begin
      if (masses_o.deta[k] == DETA_LARGEST && masses_o.code[k] == M2_SATURATED) begin
        overflow_at_max_deta = 1'b1;
      end
    end
  end

  `VY_COVER(c_m2_saturated_at_max_deta, masses_valid_o && overflow_at_max_deta)

  // PAIRS BY ROW
  // The list is held from its pulse to the masses of the same event.
  jet_list_t list_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q <= '0;
    end else if (list_valid_i) begin
      list_q <= list_i;
    end
  end

  function automatic logic forward_row(input row_t row);
    return (row < row_t'(ROW_CENTRAL_FIRST)) || (row > row_t'(ROW_CENTRAL_LAST));
  endfunction

  logic valid_at_max_deta;
  logic forward_with_central;
  logic deta_not_row_difference;

  always_comb begin
    int unsigned k;
    row_t row_difference;
    valid_at_max_deta = 1'b0;
    forward_with_central = 1'b0;
    deta_not_row_difference = 1'b0;
    k = 0;
    for (int i = 0; i < N_JETS - 1; i++) begin
      for (int j = i + 1; j < N_JETS; j++) begin
        row_difference = (list_q[i].row > list_q[j].row) ? list_q[i].row - list_q[j].row
                                                         : list_q[j].row - list_q[i].row;
        if (masses_valid_o && list_q[i].valid && list_q[j].valid) begin
          if (masses_o.deta[k] == DETA_LARGEST) valid_at_max_deta = 1'b1;
          if (forward_row(list_q[i].row) != forward_row(list_q[j].row)) begin
            forward_with_central = 1'b1;
          end
          if (masses_o.deta[k] != DETA_W'(row_difference)) deta_not_row_difference = 1'b1;
        end
        k++;
      end
    end
  end

  `VY_COVER(c_valid_pair_at_max_deta, valid_at_max_deta)
  `VY_COVER(c_forward_central_pair, forward_with_central)
  `VY_COVER(c_deta_not_row_difference, deta_not_row_difference)

  // WINDOW LIMITS
  // A limit counts only where it is programmed inside the full range, so a
  // saturated pair at the default M2_HIGH does not hit it. Cover points
  // inside a generate loop merge into one in the coverage data, so every
  // window has cover lines of its own.
  logic [N_WINDOWS-1:0] m2_at_low;
  logic [N_WINDOWS-1:0] m2_at_high;
  logic [N_WINDOWS-1:0] deta_at_low;
  logic [N_WINDOWS-1:0] deta_at_high;
  logic                 cut_counts_wide_deta;

  always_comb begin
    window_cfg_t cfg;
    m2_at_low    = '0;
    m2_at_high   = '0;
    deta_at_low  = '0;
    deta_at_high = '0;
    cut_counts_wide_deta = 1'b0;
    for (int w = 0; w < N_WINDOWS; w++) begin
      cfg = settings_i[masses_tag_o.bank].window[w];
      for (int k = 0; k < N_PAIRS; k++) begin
        if (masses_valid_o && masses_o.code[k] != '0) begin
          if (masses_o.deta[k] >= cfg.deta_low && masses_o.deta[k] <= cfg.deta_high) begin
            if (masses_o.code[k] == cfg.m2_low) m2_at_low[w] = 1'b1;
            if (masses_o.code[k] == cfg.m2_high && cfg.m2_high != M2_SATURATED) begin
              m2_at_high[w] = 1'b1;
            end
          end
          if (masses_o.code[k] >= cfg.m2_low && masses_o.code[k] <= cfg.m2_high) begin
            if (masses_o.deta[k] == cfg.deta_low && cfg.deta_low != '0) deta_at_low[w] = 1'b1;
            if (masses_o.deta[k] == cfg.deta_high && cfg.deta_high != DETA_LARGEST) begin
              deta_at_high[w] = 1'b1;
            end
            // A narrowed cut that still counts a pair wider than any central pair
            if (masses_o.deta[k] >= cfg.deta_low && masses_o.deta[k] <= cfg.deta_high &&
                masses_o.deta[k] > DETA_CENTRAL_MAX &&
                (cfg.deta_low != '0 || cfg.deta_high != DETA_LARGEST)) begin
              cut_counts_wide_deta = 1'b1;
            end
          end
        end
      end
    end
  end

  `VY_COVER(c_window0_m2_at_low, m2_at_low[0])
  `VY_COVER(c_window0_m2_at_high, m2_at_high[0])
  `VY_COVER(c_window0_deta_at_low, deta_at_low[0])
  `VY_COVER(c_window0_deta_at_high, deta_at_high[0])
  `VY_COVER(c_window1_m2_at_low, m2_at_low[1])
  `VY_COVER(c_window1_m2_at_high, m2_at_high[1])
  `VY_COVER(c_window1_deta_at_low, deta_at_low[1])
  `VY_COVER(c_window1_deta_at_high, deta_at_high[1])
  `VY_COVER(c_window2_m2_at_low, m2_at_low[2])
  `VY_COVER(c_window2_m2_at_high, m2_at_high[2])
  `VY_COVER(c_window2_deta_at_low, deta_at_low[2])
  `VY_COVER(c_window2_deta_at_high, deta_at_high[2])
  `VY_COVER(c_window3_m2_at_low, m2_at_low[3])
  `VY_COVER(c_window3_m2_at_high, m2_at_high[3])
  `VY_COVER(c_window3_deta_at_low, deta_at_low[3])
  `VY_COVER(c_window3_deta_at_high, deta_at_high[3])
  `VY_COVER(c_window4_m2_at_low, m2_at_low[4])
  `VY_COVER(c_window4_m2_at_high, m2_at_high[4])
  `VY_COVER(c_window4_deta_at_low, deta_at_low[4])
  `VY_COVER(c_window4_deta_at_high, deta_at_high[4])
  `VY_COVER(c_window5_m2_at_low, m2_at_low[5])
  `VY_COVER(c_window5_m2_at_high, m2_at_high[5])
  `VY_COVER(c_window5_deta_at_low, deta_at_low[5])
  `VY_COVER(c_window5_deta_at_high, deta_at_high[5])
  `VY_COVER(c_window6_m2_at_low, m2_at_low[6])
  `VY_COVER(c_window6_m2_at_high, m2_at_high[6])
  `VY_COVER(c_window6_deta_at_low, deta_at_low[6])
  `VY_COVER(c_window6_deta_at_high, deta_at_high[6])
  `VY_COVER(c_window7_m2_at_low, m2_at_low[7])
  `VY_COVER(c_window7_m2_at_high, m2_at_high[7])
  `VY_COVER(c_window7_deta_at_low, deta_at_low[7])
  `VY_COVER(c_window7_deta_at_high, deta_at_high[7])
  `VY_COVER(c_window_counts_wide_deta, cut_counts_wide_deta)

endmodule

bind vy_pair_mass vy_pair_mass_cover u_cover (.*);
