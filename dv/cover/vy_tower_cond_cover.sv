// Cover points of the tower conditioner and the hot-tower monitor.
`include "vy_assert.svh"

module vy_tower_cond_cover
  import vy_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input cond_event_t event_o,
    input cond_stats_t stats_o,
    input logic        hot_clear_i
);

  // Events since the last clear request. The clear acts on the event that
  // starts its conditioning after the request, whose statistics are the
  // first or second to follow it.
  localparam int unsigned CLEAR_REACH = 3;

  logic [1:0] clear_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_age_q <= 2'(CLEAR_REACH);
    end else if (hot_clear_i) begin
      clear_age_q <= '0;
    end else if (stats_o.valid && clear_age_q != 2'(CLEAR_REACH)) begin
      clear_age_q <= clear_age_q + 2'd1;
    end
  end

  `VY_COVER(c_hot_mask_set, stats_o.valid && stats_o.masks_set != '0)
  `VY_COVER(c_hot_released_quiet,
            stats_o.valid && stats_o.masks_released != '0 && clear_age_q == 2'(CLEAR_REACH))
  `VY_COVER(c_hot_released_by_clear,
            stats_o.valid && stats_o.masks_released != '0 && clear_age_q != 2'(CLEAR_REACH))
  `VY_COVER(c_auto_masked_event, event_o.valid && event_o.quality.flags[QF_AUTO_MASKED])

endmodule

bind vy_tower_cond vy_tower_cond_cover u_cover (.*);
