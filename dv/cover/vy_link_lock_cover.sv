// Cover points of the lock search.
`include "vy_assert.svh"

module vy_link_lock_cover
  import vy_pkg::*;
  import vy_link_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                search_i,
    input logic                restart_i,
    input logic  [N_LANES-1:0] search_enable_q,
    input bcid_t               orbit_i,
    input logic  [N_LANES-1:0] header_i,
    input logic  [N_LANES-1:0] header_good_i,
    input bcid_t [N_LANES-1:0] bcid_i,
    input logic  [N_LANES-1:0] frame_end_i,
    input logic  [N_LANES-1:0] frame_good_i,
    input logic  [    Q_W-1:0] q_o,
    input logic                decide_o,
    input logic                lock_o,
    input logic  [    H_W-1:0] phase0_h_o,
    input bcid_t               bcid_o
);

  localparam int unsigned LAG_MAX = EVENT_CLKS / 2;
  localparam int unsigned FIRST_EVENT_STEPS = BCID_STEP * LOCK_EVENTS_TO_START;  // 45
  localparam int unsigned LATER_REACH = EVENT_CLKS / 2;  // 40

  // SEARCH RECORDS
  // Each lane's first header in window A and in window B, its h and whether
  // its frame ended good. The lanes of the search enables take part. A header
  // in the first PERIOD_LEAD clocks of an 81-clock block has its period start
  // in the block before.
  logic [1:0] in_window;
  logic [N_LANES-1:0][1:0] seen_q;
  logic [N_LANES-1:0][1:0] open_q;
  logic [N_LANES-1:0][1:0] good_q;
  logic [N_LANES-1:0][1:0] header_ok_q;
  logic [N_LANES-1:0][1:0] block_start_q;
  logic [N_LANES-1:0][1:0][H_W-1:0] h_q;
  bcid_t [N_LANES-1:0][1:0] b_q;
  logic first_seen_q;
  logic [LANE_W-1:0] first_lane_q;
  logic [H_W-1:0] h_now;
  logic block_start_now;

  assign in_window[0] = q_o >= Q_W'(LOCK_WINDOW_A) && q_o < Q_W'(LOCK_WINDOW_B);
  assign in_window[1] = q_o >= Q_W'(LOCK_WINDOW_B) && q_o < Q_W'(LOCK_WINDOW_B + EVENT_CLKS);
  assign h_now = H_W'((q_o - Q_W'(PERIOD_LEAD)) % Q_W'(EVENT_CLKS));
  assign block_start_now = q_o % Q_W'(EVENT_CLKS) < Q_W'(PERIOD_LEAD);

  // Crossing ID moved back by a number of crossings modulo ORBIT
  function automatic bcid_t bcid_back(input bcid_t bcid, input int steps, input bcid_t orbit);
    if (orbit < bcid_t'(BCID_STEP)) return '0;
    return bcid_t'((int'(bcid) % int'(orbit) + int'(orbit) - steps % int'(orbit)) % int'(orbit));
  endfunction

  // b of a record, 9 less per 81-clock block up to its period start
  function automatic bcid_t record_b(input bcid_t bcid, input logic [Q_W-1:0] q,
                                     input bcid_t orbit);
    return bcid_back(bcid, int'(BCID_STEP) * ((int'(q) - int'(PERIOD_LEAD)) / int'(EVENT_CLKS)),
                     orbit);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q        <= '0;
      open_q        <= '0;
      good_q        <= '0;
      header_ok_q   <= '0;
      block_start_q <= '0;
      h_q           <= '0;
      b_q           <= '0;
      first_seen_q  <= 1'b0;
      first_lane_q  <= '0;
    end else if (!search_i || restart_i || decide_o) begin
      seen_q        <= '0;
      open_q        <= '0;
      good_q        <= '0;
      header_ok_q   <= '0;
      block_start_q <= '0;
      first_seen_q  <= 1'b0;
    end else begin
      for (int l = N_LANES - 1; l >= 0; l--) begin
        for (int w = 0; w < 2; w++) begin
          if (open_q[l][w] && frame_end_i[l]) begin
            open_q[l][w] <= 1'b0;
            good_q[l][w] <= good_q[l][w] && frame_good_i[l] && q_o < Q_W'(LOCK_RECORD_END);
          end
          if (header_i[l] && in_window[w] && !seen_q[l][w]) begin
            seen_q[l][w]        <= 1'b1;
            open_q[l][w]        <= 1'b1;
            good_q[l][w]        <= header_good_i[l];
            header_ok_q[l][w]   <= header_good_i[l];
            block_start_q[l][w] <= block_start_now;
            h_q[l][w]           <= h_now;
            b_q[l][w]           <= record_b(bcid_i[l], q_o, orbit_i);
          end
        end
        if (header_i[l] && in_window[0] && !first_seen_q) begin
          first_lane_q <= LANE_W'(l);
        end
      end
      if (header_i != '0 && in_window[0]) first_seen_q <= 1'b1;
    end
  end

  // LOCK CASES
  // A lane whose two records have good headers but no good frame end (a CRC
  // or length error, or an end after the records) is frame-bad. A lane
  // outside the search enables with headers in both windows sat the search
  // out.
  logic late_lane;
  logic b_only_lane;
  logic span_lane;
  logic block_start_lane;
  logic disabled_lane;
  logic frames_bad_lane;
  logic [H_W-1:0] lag;
  logic [N_LANES-1:0][1:0] record_ok;

  for (genvar l = 0; l < N_LANES; l++) begin : g_record_ok
    for (genvar w = 0; w < 2; w++) begin : g_window
      assign record_ok[l][w] = search_enable_q[l] && seen_q[l][w] && !open_q[l][w] && good_q[l][w];
    end
  end
  logic earliest_bad;
  logic earliest_outvoted;

  always_comb begin
    late_lane        = 1'b0;
    b_only_lane      = 1'b0;
    span_lane        = 1'b0;
    block_start_lane = 1'b0;
    disabled_lane    = 1'b0;
    frames_bad_lane  = 1'b0;
    lag              = '0;
    for (int l = 0; l < N_LANES; l++) begin
      for (int w = 0; w < 2; w++) begin
        lag = (h_q[l][w] >= phase0_h_o) ? h_q[l][w] - phase0_h_o
            : H_W'(EVENT_CLKS) - phase0_h_o + h_q[l][w];
        if (record_ok[l][w] && lag > H_W'(LOCK_SPAN) && lag <= H_W'(LAG_MAX)) begin
          late_lane = 1'b1;
        end
        if (record_ok[l][w] && lag == H_W'(LOCK_SPAN)) begin
          span_lane = 1'b1;
        end
        if (record_ok[l][w] && block_start_q[l][w] && lag <= H_W'(LOCK_SPAN)) begin
          block_start_lane = 1'b1;
        end
      end
      if (search_enable_q[l] && !seen_q[l][0] && seen_q[l][1] && good_q[l][1] && !open_q[l][1]) begin
        b_only_lane = 1'b1;
      end
      if (!search_enable_q[l] && seen_q[l] == 2'b11) begin
        disabled_lane = 1'b1;
      end
      if (search_enable_q[l] && seen_q[l] == 2'b11 && open_q[l] == 2'b00 && header_ok_q[l] == 2'b11
          && good_q[l] == 2'b00) begin
        frames_bad_lane = 1'b1;
      end
    end
    earliest_bad = first_seen_q && search_enable_q[first_lane_q] && !open_q[first_lane_q][0]
        && !good_q[first_lane_q][0];
    earliest_outvoted = first_seen_q && search_enable_q[first_lane_q] && good_q[first_lane_q][0]
        && !open_q[first_lane_q][0]
        && h_q[first_lane_q][0] != phase0_h_o;
  end

  `VY_COVER(c_lock_retry, decide_o && !lock_o)
  `VY_COVER(c_lock_lane_far_late, decide_o && lock_o && late_lane)
  `VY_COVER(c_lock_earliest_lane_bad, decide_o && lock_o && earliest_bad)
  `VY_COVER(c_lock_earliest_lane_outvoted, decide_o && lock_o && earliest_outvoted)
  `VY_COVER(c_lock_lane_window_b_only, decide_o && lock_o && b_only_lane)

  // MAJORITY SCAN
  // Each candidate's lane count and the scan of the lock over the candidates
  // that hold a majority, rerun from these records at the decision. The
  // winner's b is the lock's crossing ID less the 5 events up to the first
  // period start.
  function automatic int distance(input logic [H_W-1:0] h, input logic [H_W-1:0] than_h);
    return (int'(h) + int'(EVENT_CLKS) - int'(than_h)) % int'(EVENT_CLKS);
  endfunction

  function automatic logic same_events(input logic [H_W-1:0] h, input bcid_t b,
                                       input logic [H_W-1:0] than_h, input bcid_t than_b,
                                       input bcid_t orbit);
    return b == (h < than_h ? bcid_back(than_b, BCID_STEP, orbit) : than_b);
  endfunction

  function automatic logic belongs(input logic [H_W-1:0] h, input bcid_t b,
                                   input logic [H_W-1:0] cand_h, input bcid_t cand_b,
                                   input bcid_t orbit);
    return distance(h, cand_h) <= int'(LOCK_SPAN) && same_events(h, b, cand_h, cand_b, orbit);
  endfunction

  function automatic logic later(input logic [H_W-1:0] h, input bcid_t b,
                                 input logic [H_W-1:0] than_h, input bcid_t than_b,
                                 input bcid_t orbit);
    return distance(h, than_h) >= 1 && distance(h, than_h) <= int'(LATER_REACH) &&
        same_events(h, b, than_h, than_b, orbit);
  endfunction

  logic majority;
  logic [H_W-1:0] cand_h;
  bcid_t cand_b;
  int taking;
  int count;
  int count_most;
  int count_winner;
  logic lane_counted;
  bcid_t winner_b;
  logic scan_found;
  logic replaces;
  logic scan_across;
  logic [H_W-1:0] scan_h;
  bcid_t scan_b;
  logic scan_is_lock;
  logic passed_over;
  logic larger_passed_over;

  always_comb begin
    majority = 1'b0;
    cand_h = '0;
    cand_b = '0;
    taking = 0;
    count = 0;
    count_most = 0;
    count_winner = 0;
    lane_counted = 1'b0;
    winner_b = '0;
    scan_found = 1'b0;
    replaces = 1'b0;
    scan_across = 1'b0;
    scan_h = '0;
    scan_b = '0;
    passed_over = 1'b0;
    if (decide_o && orbit_i >= bcid_t'(BCID_STEP)) begin
      winner_b = bcid_back(bcid_o, FIRST_EVENT_STEPS, orbit_i);
      for (int l = 0; l < N_LANES; l++) begin
        if (search_enable_q[l]) taking = taking + 1;
      end

      // Count each candidate, then scan it in record order
      for (int l = 0; l < N_LANES; l++) begin
        for (int w = 0; w < 2; w++) begin
          cand_h = h_q[l][w];
          cand_b = b_q[l][w];
          count  = 0;
          for (int m = 0; m < N_LANES; m++) begin
            lane_counted = 1'b0;
            for (int v = 0; v < 2; v++) begin
              if (record_ok[m][v] && belongs(h_q[m][v], b_q[m][v], cand_h, cand_b, orbit_i)) begin
                lane_counted = 1'b1;
              end
            end
            if (lane_counted) count = count + 1;
          end
          majority = record_ok[l][w] && 2 * count > taking;
          if (majority && count > count_most) count_most = count;
          if (majority && cand_h == phase0_h_o && cand_b == winner_b) count_winner = count;

          replaces = !scan_found || later(cand_h, cand_b, scan_h, scan_b, orbit_i);
          if (majority && replaces) begin
            if (scan_found && cand_h < scan_h) scan_across = 1'b1;
            scan_found = 1'b1;
            scan_h = cand_h;
            scan_b = cand_b;
          end
          if (majority && later(phase0_h_o, winner_b, cand_h, cand_b, orbit_i)) begin
            passed_over = 1'b1;
          end
        end
      end
    end
  end

  assign scan_is_lock = scan_found && scan_h == phase0_h_o && scan_b == winner_b;
  assign larger_passed_over = count_winner != 0 && count_most > count_winner;

  `VY_COVER(c_lock_majority_passed_over, decide_o && lock_o && passed_over)
  `VY_COVER(c_lock_later_across_block, decide_o && lock_o && scan_is_lock && scan_across)
  `VY_COVER(c_lock_larger_count_passed_over, decide_o && lock_o && larger_passed_over)

  // LOCK SPAN AND ABSENT LANES
  `VY_COVER(c_lock_full_span, decide_o && lock_o && span_lane)
  `VY_COVER(c_lock_record_block_start, decide_o && lock_o && block_start_lane)
  `VY_COVER(c_lock_lane_disabled, decide_o && lock_o && search_enable_q != '0 && disabled_lane)
  `VY_COVER(c_lock_lane_frames_bad, decide_o && lock_o && frames_bad_lane)

endmodule

bind vy_link_lock vy_link_lock_cover u_cover (.*);
