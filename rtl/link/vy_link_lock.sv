// Majority lock search over two observation windows of header records.
`include "vy_assert.svh"

module vy_link_lock
  import vy_pkg::*;
  import vy_link_pkg::*;
(
    input  logic                clk_i,
    // The assertion macros sample the reset in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                search_i,
    input  logic                restart_i,
    input  logic  [N_LANES-1:0] lane_enable_i,
    input  bcid_t               orbit_i,
    input  logic  [N_LANES-1:0] header_i,
    input  logic  [N_LANES-1:0] header_good_i,
    input  bcid_t [N_LANES-1:0] bcid_i,
    input  logic  [N_LANES-1:0] frame_end_i,
    input  logic  [N_LANES-1:0] frame_good_i,
    output logic  [    Q_W-1:0] q_o,
    output logic                decide_o,
    output logic                lock_o,
    output logic  [    H_W-1:0] phase0_h_o,
    output bcid_t               bcid_o
);

  localparam int unsigned MODULUS_W = LOCK_E_W + BCID_W;
  localparam int unsigned COUNT_W = LANE_W + 1;
  localparam int unsigned ENABLE_LOAD_Q = LOCK_RECORD_END - 1 - RX_DELAY;  // q = 323 at the lane input
  localparam int unsigned LATER_REACH = EVENT_CLKS / 2;  // 40

  // SEARCH COUNTER
  // Words leave the receivers two clocks after the lane input, so the
  // counter starts at -2 and a header seen with value q reached the input
  // at q. qm_q runs PERIOD_LEAD clocks behind it, so it gives the h of a
  // header seen now, the q mod 81 at which that lane's period starts.
  logic [Q_W-1:0] q_q;
  logic [H_W-1:0] qm_q;
  logic clear;
  logic in_loop;
  logic reduce_load;
  logic reduce_step;
  logic [N_WINDOWS_LOCK-1:0] in_window;
  logic end_in_time;
  logic period_before;

  assign decide_o = search_i && q_q == Q_W'(LOCK_DECIDE_Q);
  assign clear = !search_i || restart_i || (decide_o && !lock_o);
  assign in_window[0] = q_q >= Q_W'(LOCK_WINDOW_A) && q_q < Q_W'(LOCK_WINDOW_B);
  assign in_window[1] = q_q >= Q_W'(LOCK_WINDOW_B) && q_q < Q_W'(LOCK_WINDOW_B + EVENT_CLKS);
  assign end_in_time = q_q < Q_W'(LOCK_RECORD_END);
  assign reduce_load = q_q == Q_W'(LOCK_REDUCE_Q - 1);
  assign reduce_step = q_q >= Q_W'(LOCK_REDUCE_Q) && q_q < Q_W'(LOCK_REDUCE_Q + LOCK_REDUCE_STEPS);
  assign in_loop = q_q >= Q_W'(LOCK_CAND_Q) && q_q < Q_W'(LOCK_CAND_Q + N_RECORDS);
  assign period_before = qm_q > H_W'(PHASE_LAST - PERIOD_LEAD);
  assign q_o = q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_q  <= SEARCH_Q_START;
      qm_q <= SEARCH_QM_START;
    end else if (clear) begin
      q_q  <= SEARCH_Q_START;
      qm_q <= SEARCH_QM_START;
    end else begin
      q_q  <= q_q + 1'b1;
      qm_q <= (qm_q == H_W'(PHASE_LAST)) ? '0 : qm_q + 1'b1;
    end
  end

  // REDUCTION MODULUS
  // Record values are brought below ORBIT by restoring subtraction of
  // ORBIT << k for k = 12 down to 0, one step per clock for all records.
  logic [MODULUS_W-1:0] modulus_q;
  logic modulus_high;

  assign modulus_high = modulus_q[MODULUS_W-1:LOCK_E_W] != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      modulus_q <= '0;
    end else if (reduce_load) begin
      modulus_q <= {orbit_i, (MODULUS_W - BCID_W)'(0)} >> 1;
    end else if (reduce_step) begin
      modulus_q <= modulus_q >> 1;
    end
  end

  // RECORDS
  // Record e holds (crossing ID - 9 * floor((q - 4) / 81) + 45) mod ORBIT,
  // which is b advanced to the first possible event, so the winner's e is
  // the expected crossing ID there. A header in the first PERIOD_LEAD clocks
  // of a window's 81-clock block has its period start in the block before,
  // and its e takes one more BCID_STEP.
  logic [N_LANES-1:0][N_WINDOWS_LOCK-1:0] seen_q;
  logic [N_LANES-1:0][N_WINDOWS_LOCK-1:0] header_good_q;
  logic [N_LANES-1:0][N_WINDOWS_LOCK-1:0] pending_q;
  logic [N_LANES-1:0][N_WINDOWS_LOCK-1:0] valid_q;
  logic [N_LANES-1:0][N_WINDOWS_LOCK-1:0][H_W-1:0] h_q;
  logic [N_LANES-1:0][N_WINDOWS_LOCK-1:0][LOCK_E_W-1:0] e_q;

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    for (genvar w = 0; w < N_WINDOWS_LOCK; w++) begin : g_window
      localparam logic [LOCK_E_W-1:0] E_OFFSET = LOCK_E_W'(BCID_STEP * (LOCK_EVENTS_TO_START - 1 - w));
      localparam logic [LOCK_E_W-1:0] E_OFFSET_BEFORE = E_OFFSET + LOCK_E_W'(BCID_STEP);

      logic capture;
      logic pending;
      logic reduce;

      assign capture = search_i && header_i[lane] && in_window[w] && !seen_q[lane][w];
      assign pending = header_i[lane] ? capture : pending_q[lane][w];
      assign reduce  = reduce_step && !modulus_high && e_q[lane][w] >= modulus_q[LOCK_E_W-1:0];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          seen_q[lane][w] <= 1'b0;
          header_good_q[lane][w] <= 1'b0;
          pending_q[lane][w] <= 1'b0;
          valid_q[lane][w] <= 1'b0;
          h_q[lane][w] <= '0;
          e_q[lane][w] <= '0;
        end else if (clear) begin
          seen_q[lane][w] <= 1'b0;
          header_good_q[lane][w] <= 1'b0;
          pending_q[lane][w] <= 1'b0;
          valid_q[lane][w] <= 1'b0;
        end else begin
          if (capture) begin
            seen_q[lane][w] <= 1'b1;
            header_good_q[lane][w] <= header_good_i[lane];
            h_q[lane][w] <= qm_q;
            e_q[lane][w] <= LOCK_E_W'(bcid_i[lane]) + (period_before ? E_OFFSET_BEFORE : E_OFFSET);
          end else if (reduce) begin
            e_q[lane][w] <= e_q[lane][w] - modulus_q[LOCK_E_W-1:0];
          end

          // One-word frames end in the clock of their header.
          pending_q[lane][w] <= pending && !frame_end_i[lane];
          if (pending && frame_end_i[lane]) begin
            valid_q[lane][w] <= (capture ? header_good_i[lane] : header_good_q[lane][w])
                && frame_good_i[lane] && end_in_time;
          end
        end
      end
    end
  end

  // SEARCH LANES
  // The enables are taken once, in the clock the lane input is at q = 323,
  // and held through the candidate loop and the decision, so a write during
  // the loop cannot count candidates over different sets of lanes.
  logic [N_LANES-1:0] search_enable_q;
  logic enable_load;
  logic enable_hold;

  assign enable_load = search_i && !clear && q_q == Q_W'(ENABLE_LOAD_Q);
  assign enable_hold = search_i && !clear && q_q > Q_W'(ENABLE_LOAD_Q) && q_q < Q_W'(LOCK_DECIDE_Q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_enable_q <= '0;
    end else if (enable_load) begin
      search_enable_q <= lane_enable_i;
    end
  end

  // CANDIDATE LOOP
  // Candidate i = q - 324 is record (lane i/2, window i%2). It is checked
  // against every record at once over a four-stage pipeline.
  logic [RECORD_IDX_W-1:0] cand_idx;
  logic [LANE_W-1:0] cand_lane;
  logic cand_window;
  logic cand_valid;
  logic [H_W-1:0] cand_h;
  bcid_t cand_e;
  logic c1_valid_q;
  logic [H_W-1:0] c1_h_q;
  bcid_t c1_e_q;
  logic c2_valid_q;
  logic [H_W-1:0] c2_h_q;
  bcid_t c2_e_q;
  bcid_t c2_e_prev_q;  // e - 9 mod ORBIT
  logic c3_valid_q;
  logic [H_W-1:0] c3_h_q;
  bcid_t c3_e_q;
  bcid_t c3_e_prev_q;
  logic [N_LANES-1:0] c3_hit_q;
  logic c4_valid_q;
  logic [H_W-1:0] c4_h_q;
  bcid_t c4_e_q;
  bcid_t c4_e_prev_q;
  logic [COUNT_W-1:0] c4_count_q;
  logic [H_W-1:0] best_h_q;
  bcid_t best_e_q;
  bcid_t best_e_prev_q;  // e - 9 mod ORBIT
  logic [N_LANES-1:0] lane_hit;
  logic [COUNT_W-1:0] hit_count;
  logic [COUNT_W-1:0] enabled_count;

  assign cand_idx = in_loop ? RECORD_IDX_W'(q_q - Q_W'(LOCK_CAND_Q)) : '0;
  assign cand_lane = cand_idx[RECORD_IDX_W-1:1];
  assign cand_window = cand_idx[0];

  // Select as an AND-OR mux, so no index can pass the last lane.
  always_comb begin
    cand_valid = 1'b0;
    cand_h = '0;
    cand_e = '0;
    for (int l = 0; l < N_LANES; l++) begin
      if (cand_lane == LANE_W'(l)) begin
        cand_valid = valid_q[l][cand_window] && search_enable_q[l];
        cand_h = h_q[l][cand_window];
        cand_e = e_q[l][cand_window][BCID_W-1:0];
      end
    end
  end

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_match
    logic [N_WINDOWS_LOCK-1:0] belongs;

    for (genvar w = 0; w < N_WINDOWS_LOCK; w++) begin : g_window
      logic wraps;
      logic [H_W:0] distance;

      assign wraps = h_q[lane][w] < c2_h_q;
      assign distance = wraps ? (H_W + 1)'(h_q[lane][w]) + (H_W + 1)'(EVENT_CLKS) - (H_W + 1)'(c2_h_q)
                              : (H_W + 1)'(h_q[lane][w]) - (H_W + 1)'(c2_h_q);
      assign belongs[w] = valid_q[lane][w] && distance <= (H_W + 1)'(LOCK_SPAN)
          && e_q[lane][w][BCID_W-1:0] == (wraps ? c2_e_prev_q : c2_e_q);
    end

    assign lane_hit[lane] = search_enable_q[lane] && (belongs != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c2_valid_q <= 1'b0;
      c3_valid_q <= 1'b0;
      c4_valid_q <= 1'b0;
      c1_h_q <= '0;
      c1_e_q <= '0;
      c2_h_q <= '0;
      c2_e_q <= '0;
      c2_e_prev_q <= '0;
      c3_h_q <= '0;
      c3_e_q <= '0;
      c3_e_prev_q <= '0;
      c3_hit_q <= '0;
      c4_h_q <= '0;
      c4_e_q <= '0;
      c4_e_prev_q <= '0;
      c4_count_q <= '0;
    end else begin
      // Select
      c1_valid_q <= search_i && in_loop && !clear && cand_valid;
      c1_h_q <= cand_h;
      c1_e_q <= cand_e;

      // Previous crossing
      c2_valid_q <= c1_valid_q && !clear;
      c2_h_q <= c1_h_q;
      c2_e_q <= c1_e_q;
      c2_e_prev_q <= (c1_e_q >= bcid_t'(BCID_STEP)) ? c1_e_q - bcid_t'(BCID_STEP)
                                                    : c1_e_q + orbit_i - bcid_t'(BCID_STEP);

      // Match all records
      c3_valid_q <= c2_valid_q && !clear;
      c3_h_q <= c2_h_q;
      c3_e_q <= c2_e_q;
      c3_e_prev_q <= c2_e_prev_q;
      c3_hit_q <= lane_hit;

      // Count lanes
      c4_valid_q <= c3_valid_q && !clear;
      c4_h_q <= c3_h_q;
      c4_e_q <= c3_e_q;
      c4_e_prev_q <= c3_e_prev_q;
      c4_count_q <= hit_count;
    end
  end

  // LANE COUNTS
  vy_popcount #(
      .WIDTH  (N_LANES),
      .COUNT_W(COUNT_W)
  ) u_hit_count (
      .bits_i (c3_hit_q),
      .count_o(hit_count)
  );

  vy_popcount #(
      .WIDTH  (N_LANES),
      .COUNT_W(COUNT_W)
  ) u_enabled_count (
      .bits_i (search_enable_q),
      .count_o(enabled_count)
  );

  // BEST CANDIDATE
  // A majority candidate replaces the best when it lies 1 to 40 clocks after
  // it, with the best's e, or with the best's e minus 9 past the end of the
  // 81-clock block.
  logic c4_majority;
  logic c4_wraps;
  logic [H_W:0] c4_distance;
  logic c4_later;
  logic best_found_q;

  assign c4_majority = {c4_count_q, 1'b0} > {1'b0, enabled_count};
  assign c4_wraps = c4_h_q < best_h_q;
  assign c4_distance = c4_wraps ? (H_W + 1)'(c4_h_q) + (H_W + 1)'(EVENT_CLKS) - (H_W + 1)'(best_h_q)
                                : (H_W + 1)'(c4_h_q) - (H_W + 1)'(best_h_q);
  assign c4_later = c4_distance != '0 && c4_distance <= (H_W + 1)'(LATER_REACH)
      && c4_e_q == (c4_wraps ? best_e_prev_q : best_e_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_found_q <= 1'b0;
      best_h_q <= '0;
      best_e_q <= '0;
      best_e_prev_q <= '0;
    end else if (clear) begin
      best_found_q <= 1'b0;
      best_h_q <= '0;
      best_e_q <= '0;
      best_e_prev_q <= '0;
    end else if (c4_valid_q && c4_majority && (!best_found_q || c4_later)) begin
      best_found_q <= 1'b1;
      best_h_q <= c4_h_q;
      best_e_q <= c4_e_q;
      best_e_prev_q <= c4_e_prev_q;
    end
  end

  // DECISION
  assign lock_o = enabled_count == '0 || best_found_q;
  assign phase0_h_o = enabled_count == '0 ? '0 : best_h_q;
  assign bcid_o = enabled_count == '0 ? '0 : best_e_q;

  // ASSERTIONS
  logic window_start;

  assign window_start = q_q == Q_W'(LOCK_WINDOW_A) || q_q == Q_W'(LOCK_WINDOW_B);

  `VY_ASSERT_INIT(a_decide_before_start, LOCK_DECIDE_Q + 1 < LOCK_FIRST_Q)
  `VY_ASSERT_INIT(a_loop_after_reduction, LOCK_REDUCE_Q + LOCK_REDUCE_STEPS <= LOCK_CAND_Q)
  `VY_ASSERT_INIT(a_enables_before_loop, ENABLE_LOAD_Q < LOCK_CAND_Q)
  `VY_ASSERT(a_qm_at_windows, search_i && window_start |-> qm_q == H_W'(EVENT_CLKS - PERIOD_LEAD))
  `VY_ASSERT(a_pipeline_idle_at_decision,
             decide_o |-> !c1_valid_q && !c2_valid_q && !c3_valid_q && !c4_valid_q)
  `VY_ASSERT(a_search_enable_held, enable_hold |=> $stable(search_enable_q))
  `VY_ASSERT(a_winner_below_orbit, decide_o && best_found_q |-> best_e_q < orbit_i)
  `VY_ASSERT(a_count_in_range, c4_valid_q |-> c4_count_q != '0 && c4_count_q <= enabled_count)
  `VY_ASSERT_KNOWN(a_decision_known, {decide_o, lock_o})

endmodule
