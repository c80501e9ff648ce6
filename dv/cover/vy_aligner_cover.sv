// Cover points of the aligner.
`include "vy_assert.svh"

module vy_aligner_cover
  import vy_pkg::*;
  import vy_link_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input rx_to_align_t [N_LANES-1:0] rx_i,
    input logic         [N_LANES-1:0] lane_enable_i,
    input logic         [ SLOT_W-1:0] slot_i,
    input logic                       locked_o,
    input link_stats_t                link_stats_o,
    input phase_t                     phase_q,
    input logic                       phase_zero_q,
    input logic                       open,
    input logic                       searching,
    input logic                       search_begin,
    input logic                       decide
);

  // Header and frame-end events are seen RX_DELAY clocks after the lane input,
  // and phase_q counts from the period start, PERIOD_LEAD clocks before phase 0.
  localparam int unsigned SEEN_AT_0 = PERIOD_LEAD + RX_DELAY;  // header at phase 0
  localparam phase_t HEADER_EARLY = phase_t'(SEEN_AT_0 - JITTER_MAX);  // 2 early
  localparam phase_t HEADER_AT_LIMIT = phase_t'(SEEN_AT_0 + SKEW_MAX);  // 4 late
  localparam phase_t HEADER_PAST_LIMIT = phase_t'(SEEN_AT_0 + ON_TIME_LATE + 1);  // 7 late
  localparam phase_t TRAILER_AT_LIMIT = phase_t'(SEEN_AT_0 + PHASE_TRAILER + SKEW_MAX);  // 69
  localparam phase_t HEADER_ON_TIME_EARLY = phase_t'(SEEN_AT_0 - ON_TIME_EARLY);  // 6 early
  localparam phase_t HEADER_ON_TIME_LATE = phase_t'(SEEN_AT_0 + ON_TIME_LATE);  // 6 late
  localparam phase_t TRAILER_ON_TIME_LATE = phase_t'(SEEN_AT_0 + PHASE_TRAILER + ON_TIME_LATE);

  // VERDICT KINDS
  logic [VERDICT_OVERFLOW:0] kind_seen;
  logic                      late_seen;

  always_comb begin
    kind_seen = '0;
    late_seen = 1'b0;
    for (int l = 0; l < N_LANES; l++) begin
      for (int k = 0; k <= VERDICT_OVERFLOW; k++) begin
        if (link_stats_o.verdict[l] == VERDICT_CODE_W'(k)) kind_seen[k] = 1'b1;
      end
      if (link_stats_o.verdict[l] == VERDICT_LATE) late_seen = 1'b1;
    end
  end

  `VY_COVER(c_verdict_good, link_stats_o.valid && kind_seen[VERDICT_GOOD])
  `VY_COVER(c_verdict_disabled, link_stats_o.valid && kind_seen[VERDICT_DISABLED])
  `VY_COVER(c_verdict_length, link_stats_o.valid && kind_seen[VERDICT_LENGTH])
  `VY_COVER(c_verdict_header, link_stats_o.valid && kind_seen[VERDICT_HEADER])
  `VY_COVER(c_verdict_crc, link_stats_o.valid && kind_seen[VERDICT_CRC])
  `VY_COVER(c_verdict_overflow, link_stats_o.valid && kind_seen[VERDICT_OVERFLOW])
  `VY_COVER(c_verdict_late, link_stats_o.valid && late_seen)

  // WRONG CROSSING ID IN A RUN
  // A header verdict whose header had a good marker, lane number and slot
  // can only come from the crossing ID.
  logic [N_LANES-1:0] fields_ok_q;
  logic [N_LANES-1:0] good_before_q;
  logic [N_LANES-1:0] bcid_only;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fields_ok_q   <= '0;
      good_before_q <= '0;
    end else begin
      for (int l = 0; l < N_LANES; l++) begin
        if (rx_i[l].header) fields_ok_q[l] <= rx_i[l].header_ok && rx_i[l].slot == slot_i;
        if (link_stats_o.valid) good_before_q[l] <= link_stats_o.verdict[l] == VERDICT_GOOD;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      bcid_only[l] = link_stats_o.verdict[l] == VERDICT_HEADER && fields_ok_q[l] && good_before_q[l];
    end
  end

  `VY_COVER(c_wrong_bcid_mid_run, link_stats_o.valid && locked_o && bcid_only != '0)

  // LOCK WITHOUT LANES
  `VY_COVER(c_lock_no_lane, !$past(locked_o) && locked_o && lane_enable_i == '0)

  // SKEW AND JITTER LIMITS
  // The phases of the header and of the end of each lane's frame for the
  // event, taken like the lane tracker takes the frame. The verdicts come
  // with row 0 at phase 75, before the next period start clears them. A
  // header seen in the last clock of the period before reached the lane
  // input 7 clocks before phase 0.
  logic   [N_LANES-1:0] framed_q;
  logic   [N_LANES-1:0] in_frame_q;
  logic   [N_LANES-1:0] ended_good_q;
  phase_t [N_LANES-1:0] header_phase_q;
  phase_t [N_LANES-1:0] end_phase_q;
  logic   [N_LANES-1:0] before_start_q;
  logic   [N_LANES-1:0] early_good;
  logic   [N_LANES-1:0] at_limit_good;
  logic   [N_LANES-1:0] past_limit_late;
  logic   [N_LANES-1:0] on_time_early_good;
  logic   [N_LANES-1:0] on_time_late_good;
  logic   [N_LANES-1:0] past_early_limit_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      framed_q       <= '0;
      in_frame_q     <= '0;
      ended_good_q   <= '0;
      header_phase_q <= '0;
      end_phase_q    <= '0;
      before_start_q <= '0;
    end else begin
      for (int l = 0; l < N_LANES; l++) begin
        if (phase_q == phase_t'(PHASE_LAST)) before_start_q[l] <= rx_i[l].header;
        if (rx_i[l].header && open && (phase_zero_q || !framed_q[l])) begin
          framed_q[l]       <= 1'b1;
          in_frame_q[l]     <= !rx_i[l].frame_end;
          ended_good_q[l]   <= 1'b0;
          header_phase_q[l] <= phase_q;
        end else if (phase_zero_q) begin
          framed_q[l]     <= 1'b0;
          in_frame_q[l]   <= 1'b0;
          ended_good_q[l] <= 1'b0;
        end else if (in_frame_q[l] && rx_i[l].frame_end) begin
          in_frame_q[l]   <= 1'b0;
          ended_good_q[l] <= !rx_i[l].length_error && !rx_i[l].crc_error;
          end_phase_q[l]  <= phase_q;
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      early_good[l] = link_stats_o.verdict[l] == VERDICT_GOOD && framed_q[l]
          && header_phase_q[l] == HEADER_EARLY;
      at_limit_good[l] = link_stats_o.verdict[l] == VERDICT_GOOD && framed_q[l]
          && header_phase_q[l] == HEADER_AT_LIMIT && ended_good_q[l]
          && end_phase_q[l] == TRAILER_AT_LIMIT;
      past_limit_late[l] = link_stats_o.verdict[l] == VERDICT_LATE && framed_q[l]
          && header_phase_q[l] == HEADER_PAST_LIMIT;
      on_time_early_good[l] = link_stats_o.verdict[l] == VERDICT_GOOD && framed_q[l]
          && header_phase_q[l] == HEADER_ON_TIME_EARLY;
      on_time_late_good[l] = link_stats_o.verdict[l] == VERDICT_GOOD && framed_q[l]
          && header_phase_q[l] == HEADER_ON_TIME_LATE && ended_good_q[l]
          && end_phase_q[l] == TRAILER_ON_TIME_LATE;
      past_early_limit_late[l] = link_stats_o.verdict[l] == VERDICT_LATE && !framed_q[l]
          && before_start_q[l];
    end
  end

  `VY_COVER(c_lane_jitter_early_good, link_stats_o.valid && early_good != '0)
  `VY_COVER(c_lane_skew_limit_good, link_stats_o.valid && at_limit_good != '0)
  `VY_COVER(c_lane_past_skew_limit_late, link_stats_o.valid && past_limit_late != '0)
  `VY_COVER(c_lane_on_time_early_good, link_stats_o.valid && on_time_early_good != '0)
  `VY_COVER(c_lane_on_time_late_good, link_stats_o.valid && on_time_late_good != '0)
  `VY_COVER(c_lane_past_early_limit_late, link_stats_o.valid && past_early_limit_late != '0)

  // LANES ABSENT FROM THE SEARCH
  // A lane disabled at the lock decision or with a CRC error in a frame of
  // the last search, good in an event after the lock.
  logic [N_LANES-1:0] absent_q;
  logic [N_LANES-1:0] absent_good;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      absent_q <= '0;
    end else if (search_begin) begin
      absent_q <= '0;
    end else if (searching) begin
      for (int l = 0; l < N_LANES; l++) begin
        if ((decide && !lane_enable_i[l]) || (rx_i[l].frame_end && rx_i[l].crc_error)) begin
          absent_q[l] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      absent_good[l] = absent_q[l] && link_stats_o.verdict[l] == VERDICT_GOOD;
    end
  end

  `VY_COVER(c_lane_good_after_absent_search, link_stats_o.valid && absent_good != '0)

endmodule

bind vy_aligner vy_aligner_cover u_cover (.*);
