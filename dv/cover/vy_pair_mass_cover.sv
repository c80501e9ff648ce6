// Cover points of the pair masses and the mass windows.
`include "vy_assert.svh"

module vy_pair_mass_cover
  import vy_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input mass_settings_t [1:0] settings_i,
    input logic                 masses_valid_o,
    input event_tag_t           masses_tag_o,
    input masses_t              masses_o
);

  localparam logic [DETA_W-1:0] DETA_MAX = DETA_W'(N_ROWS - 1);

  // A pair with code 0 is empty or has no mass, and counts for no limit.
  logic overflow_at_max_deta;

  always_comb begin
    overflow_at_max_deta = 1'b0;
    for (int k = 0; k < N_PAIRS; k++) begin
      if (masses_o.deta[k] == DETA_MAX && masses_o.code[k] == M2_SATURATED) overflow_at_max_deta = 1'b1;
    end
  end

  `VY_COVER(c_m2_saturated_at_max_deta, masses_valid_o && overflow_at_max_deta)

  // WINDOW LIMITS
  // A limit counts only where it is programmed inside the full range, so a
  // saturated pair at the default M2_HIGH does not hit it. Cover points
  // inside a generate loop merge into one in the coverage data, so every
  // window has cover lines of its own.
  logic [N_WINDOWS-1:0] m2_at_low;
  logic [N_WINDOWS-1:0] m2_at_high;
  logic [N_WINDOWS-1:0] deta_at_low;
  logic [N_WINDOWS-1:0] deta_at_high;

  always_comb begin
    window_cfg_t cfg;
    m2_at_low    = '0;
    m2_at_high   = '0;
    deta_at_low  = '0;
    deta_at_high = '0;
    for (int w = 0; w < N_WINDOWS; w++) begin
      cfg = settings_i[masses_tag_o.bank].window[w];
      for (int k = 0; k < N_PAIRS; k++) begin
        if (masses_valid_o && masses_o.code[k] != '0) begin
          if (masses_o.deta[k] >= cfg.deta_low && masses_o.deta[k] <= cfg.deta_high) begin
            if (masses_o.code[k] == cfg.m2_low) m2_at_low[w] = 1'b1;
            if (masses_o.code[k] == cfg.m2_high && cfg.m2_high != M2_SATURATED) m2_at_high[w] = 1'b1;
          end
          if (masses_o.code[k] >= cfg.m2_low && masses_o.code[k] <= cfg.m2_high) begin
            if (masses_o.deta[k] == cfg.deta_low && cfg.deta_low != '0) deta_at_low[w] = 1'b1;
            if (masses_o.deta[k] == cfg.deta_high && cfg.deta_high != DETA_MAX) deta_at_high[w] = 1'b1;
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

endmodule

bind vy_pair_mass vy_pair_mass_cover u_cover (.*);
