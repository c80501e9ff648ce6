// Cover points of the tower conditioner and the hot-tower monitor.
`include "vy_assert.svh"

module vy_tower_cond_cover
  import vy_pkg::*;
  import vy_tower_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input cond_settings_t [1:0] settings_i,
    input row_ctl_t             row_ctl_i,
    input tower_row_t           row_towers_i,
    input quality_t             quality_i,
    input cond_event_t          event_o,
    input cond_stats_t          stats_o,
    input logic                 hot_clear_i,
    input row_ctl_t             row_ctl_o,
    input ctower_row_t          row_towers_o,

    // Stage 1 of the conditioner
    input row_ctl_t s1_ctl_q,
    input logic [N_PHI-1:0] auto_mask1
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

  // ELECTROMAGNETIC SHAPE
  // Towers of good lanes with even parity, where one of the two tests alone
  // decides the em bit.
  logic [HAD_FRAC_W-1:0] had_frac_max;
  logic fg_veto;
  logic [N_PHI-1:0] frac_below;
  logic [N_PHI-1:0] frac_at;
  logic [N_PHI-1:0] frac_above;
  logic [N_PHI-1:0] fine_grain_alone;

  assign had_frac_max = settings_i[row_ctl_i.tag.bank].eg_had_frac_max;
  assign fg_veto = settings_i[row_ctl_i.tag.bank].eg_fg_veto;

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      logic live;
      logic vetoed;
      live = !quality_i.lanes[p>>LANE_OF_PHI_SHIFT] && !(^row_towers_i[p]);
      vetoed = row_towers_i[p].fine_grain && fg_veto;
      frac_below[p] = live && !vetoed && (row_towers_i[p].had_frac < had_frac_max);
      frac_at[p] = live && !vetoed && (row_towers_i[p].had_frac == had_frac_max);
      frac_above[p] = live && (row_towers_i[p].had_frac > had_frac_max);
      fine_grain_alone[p] = live && row_towers_i[p].fine_grain &&
          (row_towers_i[p].had_frac <= had_frac_max);
    end
  end

  `VY_COVER(c_em_had_frac_below_max, row_ctl_i.valid && (frac_below != '0))
  `VY_COVER(c_em_had_frac_at_max, row_ctl_i.valid && (frac_at != '0))
  `VY_COVER(c_em_had_frac_above_max, row_ctl_i.valid && (frac_above != '0))
  `VY_COVER(c_em_fine_grain_veto_on, row_ctl_i.valid && fg_veto && (fine_grain_alone != '0))
  `VY_COVER(c_em_fine_grain_veto_off, row_ctl_i.valid && !fg_veto && (fine_grain_alone != '0))

  // FORWARD ROWS
  // Towers of rows 0 to 3 and 60 to 63 under the rules that zero or flag a
  // tower.
  function automatic logic forward_row(input row_t row);
    return (row < row_t'(ROW_CENTRAL_FIRST)) || (row > row_t'(ROW_CENTRAL_LAST));
  endfunction

  logic forward_in;
  logic forward_stage1;
  logic forward_out;
  logic [N_PHI-1:0] parity_error;
  logic [N_PHI-1:0] sat_out;

  assign forward_in = row_ctl_i.valid && forward_row(row_ctl_i.row);
  assign forward_stage1 = s1_ctl_q.valid && forward_row(s1_ctl_q.row);
  assign forward_out = row_ctl_o.valid && forward_row(row_ctl_o.row);

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      parity_error[p] = !quality_i.lanes[p>>LANE_OF_PHI_SHIFT] && (^row_towers_i[p]);
      sat_out[p] = row_towers_o[p].sat;
    end
  end

  `VY_COVER(c_forward_auto_masked, forward_stage1 && (auto_mask1 != '0))
  `VY_COVER(c_forward_parity_error, forward_in && (parity_error != '0))
  `VY_COVER(c_forward_saturated, forward_out && (sat_out != '0))
  `VY_COVER(c_forward_zeroed_lane, forward_in && (quality_i.lanes != '0))

  // HOT TOWERS
  `VY_COVER(c_hot_mask_set, stats_o.valid && stats_o.masks_set != '0)
  `VY_COVER(c_hot_released_quiet,
            stats_o.valid && stats_o.masks_released != '0 && clear_age_q == 2'(CLEAR_REACH))
  `VY_COVER(c_hot_released_by_clear,
            stats_o.valid && stats_o.masks_released != '0 && clear_age_q != 2'(CLEAR_REACH))
  `VY_COVER(c_auto_masked_event, event_o.valid && event_o.quality.flags[QF_AUTO_MASKED])

endmodule

bind vy_tower_cond vy_tower_cond_cover u_cover (.*);
