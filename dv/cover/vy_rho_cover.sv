// Cover points of the pile-up density estimator.
`include "vy_assert.svh"

module vy_rho_cover
  import vy_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input rho_settings_t [1:0] settings_i,
    input store_write_t        store_write_i,
    // Only the start, bank and result of an event are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input row_ctl_t            row_ctl_i,
    input link_stats_t         link_stats_i,
    input rho_t                rho_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned LEVELS = 1 << RHO_CAP_W;
  localparam rho_value_t RHO_LARGEST = rho_value_t'(15 << RHO_FRAC_W);

  // COUNTED TOWERS AT EVERY LEVEL
  // Lane l saw a counted tower whose e is exactly t.
  logic [N_LANES-1:0][LEVELS-1:0] level_seen_q;
  logic [N_LANES-1:0][LEVELS-1:0] level_now;
  logic                           counted_row;

  assign counted_row = store_write_i.valid && 32'(store_write_i.row) >= ROW_CENTRAL_FIRST &&
                       32'(store_write_i.row) <= ROW_CENTRAL_LAST;

  always_comb begin
    level_now = '0;
    for (int l = 0; l < N_LANES; l++) begin
      for (int k = 0; k < TOWERS_PER_LANE; k++) begin
        tower_t tower;
        tower = store_write_i.towers[TOWERS_PER_LANE*l+k];
        if (!(^tower) && !tower.sat && 32'(tower.et) < LEVELS) begin
          level_now[l][tower.et[RHO_CAP_W-1:0]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_seen_q <= '0;
    end else if (store_write_i.valid) begin
      if (store_write_i.row == '0) begin
        level_seen_q <= '0;
      end else if (counted_row) begin
        level_seen_q <= level_seen_q | level_now;
      end
    end
  end

  // RELEASE OF AN EVENT
  logic                 release_event;
  logic [RHO_CAP_W-1:0] cap;
  logic                 tower_at_cap;

  assign release_event = row_ctl_i.valid && row_ctl_i.first;
  assign cap = settings_i[row_ctl_i.tag.bank].rho_cap;

  always_comb begin
    tower_at_cap = 1'b0;
    for (int l = 0; l < N_LANES; l++) begin
      if (link_stats_i.verdict[l] == VERDICT_GOOD && level_seen_q[l][cap]) tower_at_cap = 1'b1;
    end
  end

  `VY_COVER(c_rho_cap_zero, release_event && cap == '0)
  `VY_COVER(c_rho_cap_one, release_event && cap == RHO_CAP_W'(1))
  `VY_COVER(c_rho_cap_largest, release_event && cap == '1)
  `VY_COVER(c_rho_tower_at_cap, release_event && link_stats_i.valid && cap != '0 && tower_at_cap)
  `VY_COVER(c_rho_bank_zero, release_event && !row_ctl_i.tag.bank)
  `VY_COVER(c_rho_bank_one, release_event && row_ctl_i.tag.bank)

  // RESULT
  `VY_COVER(c_rho_good_none, rho_o.valid && rho_o.good == '0)
  `VY_COVER(c_rho_good_one, rho_o.valid && rho_o.good == RHO_GOOD_W'(1))
  `VY_COVER(c_rho_good_all, rho_o.valid && 32'(rho_o.good) == N_LANES)
  `VY_COVER(c_rho_largest, rho_o.valid && rho_o.rho == RHO_LARGEST)

endmodule

bind vy_rho vy_rho_cover u_cover (.*);
