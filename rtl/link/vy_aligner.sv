// Link aligner: event timebase, lock, row assembly, lane verdicts and release.
`include "vy_assert.svh"

module vy_aligner
  import vy_pkg::*;
  import vy_link_pkg::*;
(
    input  logic                       clk_i,
    // The assertion macros sample the reset in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  rx_to_align_t [N_LANES-1:0] rx_i,
    output align_to_rx_t [N_LANES-1:0] rx_o,
    input  logic                       run_i,
    input  logic                       resync_i,
    input  logic         [N_LANES-1:0] lane_enable_i,
    input  logic         [ SLOT_W-1:0] slot_i,
    input  bcid_t                      orbit_i,
    input  logic                       init_done_i,
    input  logic                       active_bank_i,
    output logic                       locked_o,
    output logic                       searching_o,
    output row_ctl_t                   row_ctl_o,
    output tower_row_t                 row_towers_o,
    output quality_t                   quality_o,
    output link_stats_t                link_stats_o,
    output store_write_t               store_write_o
);

  localparam row_t LAST_ROW = row_t'(N_ROWS - 1);

  // LANE FIELDS
  logic [N_LANES-1:0] header;
  logic [N_LANES-1:0] header_good;
  bcid_t [N_LANES-1:0] header_bcid;
  logic [N_LANES-1:0] frame_end;
  logic [N_LANES-1:0] frame_good;
  logic [N_LANES-1:0] head_valid;
  logic [N_LANES-1:0][WORD_W-1:0] head_data;

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_fields
    assign header[lane] = rx_i[lane].header;
    assign header_good[lane] = rx_i[lane].header_ok && rx_i[lane].slot == slot_i;
    assign header_bcid[lane] = rx_i[lane].bcid;
    assign frame_end[lane] = rx_i[lane].frame_end;
    assign frame_good[lane] = !rx_i[lane].length_error && !rx_i[lane].crc_error;
    assign head_valid[lane] = rx_i[lane].head_valid;
    assign head_data[lane] = rx_i[lane].head_data;
  end

  // TIMEBASE
  align_state_e state_q;
  align_state_e state_d;
  phase_t phase_q;
  phase_t phase_d;
  phase_t phase_after_lock;
  logic arrival_q;  // the current period carries an event
  logic arrival_d;
  logic stop_pending_q;
  logic stop_pending_d;
  bcid_t expected_q;
  bcid_t expected_next_q;
  bcid_t expected;
  logic write_bank_q;
  logic [Q_W-1:0] search_q;
  logic decide;
  logic lock_taken;
  logic [H_W-1:0] lock_h;
  bcid_t lock_bcid;
  logic searching;
  logic timebase_on;
  logic phase_zero_q;  // registered copy of phase_q == 0, it gates every FIFO push
  logic phase_zero_d;
  logic init_done_q;
  logic stop_request;
  logic lock_now;
  logic event_start;
  logic open;
  logic verdict_load;
  logic release_busy;
  logic search_begin;
  bcid_t orbit_q;  // ORBIT in use, taken when a search starts
  logic locked_q;
  logic searching_q;

  assign searching = state_q == ALIGN_SEARCH || state_q == ALIGN_ARMED;
  assign timebase_on = state_q == ALIGN_ARMED || state_q == ALIGN_RUN || state_q == ALIGN_DRAIN;
  assign stop_request = !run_i || resync_i || stop_pending_q;
  assign lock_now = state_q == ALIGN_SEARCH && run_i && !resync_i && decide && lock_taken;
  assign event_start = phase_zero_q && ((state_q == ALIGN_RUN && !stop_request)
      || (state_q == ALIGN_ARMED && run_i && !resync_i && search_q >= Q_W'(LOCK_FIRST_Q)));
  assign open = phase_zero_q ? event_start : arrival_q;
  assign verdict_load = arrival_q && phase_q == phase_t'(PERIOD_VERDICT_LOAD);
  assign expected = phase_zero_q ? expected_next_q : expected_q;
  assign search_begin = state_q == ALIGN_IDLE || (searching && resync_i)
      || (state_q == ALIGN_SEARCH && decide && !lock_taken);
  assign phase_after_lock = (phase_t'(lock_h) <= phase_t'(PHASE_AT_DECISION))
      ? phase_t'(PHASE_AT_DECISION) - phase_t'(lock_h)
      : phase_t'(PHASE_AT_DECISION + EVENT_CLKS) - phase_t'(lock_h);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ALIGN_IDLE: begin
        if (run_i && init_done_q && !release_busy) begin
          state_d = ALIGN_SEARCH;
        end
      end
      ALIGN_SEARCH, ALIGN_ARMED: begin
        if (!run_i) begin
          state_d = ALIGN_IDLE;
        end else if (resync_i) begin
          state_d = ALIGN_SEARCH;
        end else if (lock_now) begin
          state_d = ALIGN_ARMED;
        end else if (event_start) begin
          state_d = ALIGN_RUN;
        end
      end
      ALIGN_RUN: begin
        if (phase_zero_q && stop_request) begin
          state_d = ALIGN_DRAIN;
        end
      end
      ALIGN_DRAIN: begin
        if (!release_busy) begin
          state_d = ALIGN_IDLE;
        end
      end
      default: state_d = ALIGN_IDLE;
    endcase
  end

  always_comb begin
    phase_d = phase_q;
    phase_zero_d = phase_zero_q;
    if (lock_now) begin
      phase_d = phase_after_lock;
      phase_zero_d = phase_after_lock == '0;
    end else if (timebase_on) begin
      phase_d = (phase_q == phase_t'(PHASE_LAST)) ? '0 : phase_q + 1'b1;
      phase_zero_d = phase_q == phase_t'(PHASE_LAST);
    end

    arrival_d = arrival_q;
    if (!timebase_on) begin
      arrival_d = 1'b0;
    end else if (phase_zero_q) begin
      arrival_d = event_start;
    end

    stop_pending_d = stop_pending_q;
    if (state_q != ALIGN_RUN || phase_zero_q) begin
      stop_pending_d = 1'b0;
    end else if (resync_i || !run_i) begin
      stop_pending_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ALIGN_IDLE;
      phase_q <= '0;
      phase_zero_q <= 1'b1;
      arrival_q <= 1'b0;
      stop_pending_q <= 1'b0;
      init_done_q <= 1'b0;
      expected_q <= '0;
      expected_next_q <= '0;
      write_bank_q <= 1'b0;
      orbit_q <= ORBIT_DEFAULT;
      locked_q <= 1'b0;
      searching_q <= 1'b0;
    end else begin
      state_q <= state_d;
      phase_q <= phase_d;
      phase_zero_q <= phase_zero_d;
      arrival_q <= arrival_d;
      stop_pending_q <= stop_pending_d;
      init_done_q <= init_done_i;
      locked_q <= state_d == ALIGN_RUN;
      searching_q <= state_d == ALIGN_SEARCH || state_d == ALIGN_ARMED;

      if (lock_now) begin
        expected_next_q <= lock_bcid;
      end else if (event_start) begin
        expected_q <= expected_next_q;
        expected_next_q <= bcid_add(expected_next_q, (BCID_W + 1)'(BCID_STEP), orbit_q);
      end

      if (event_start) begin
        write_bank_q <= !write_bank_q;
      end

      // A write to ORBIT while locked acts only from the next search.
      if (search_begin) begin
        orbit_q <= orbit_i;
      end
    end
  end

  assign locked_o = locked_q;
  assign searching_o = searching_q;

  // RECEIVER CONTROL
  // The receivers act on take, cancel and the due row in the clock they
  // arrive, so all of them are formed a clock ahead. Whether a period start
  // begins an event depends on RUN and RESYNC in that clock, so the take
  // decision for it assumes a start in RUN and ARMED, and cancel flushes the
  // FIFOs in the clock after when no event started.
  logic start_next;
  logic open_next;
  logic open_expected_q;
  logic cancel_q;
  logic due_d;
  logic due_q;
  row_t due_row_q;

  assign start_next = (state_d == ALIGN_RUN && !stop_pending_d) || state_d == ALIGN_ARMED;
  assign open_next = phase_zero_d ? start_next : arrival_d;
  assign due_d = arrival_d && phase_d >= phase_t'(PERIOD_ROW0_DUE)
      && phase_d <= phase_t'(PERIOD_ROW_LAST_DUE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_expected_q <= 1'b0;
      cancel_q <= 1'b0;
      due_q <= 1'b0;
      due_row_q <= '0;
    end else begin
      open_expected_q <= open_next;
      cancel_q <= open_expected_q && !open;
      due_q <= due_d;
      // Loaded only for a due row, so the phases after the last one never
      // carry a row number that wrapped to 0.
      if (due_d) begin
        due_row_q <= row_t'(phase_d - phase_t'(PERIOD_ROW0_DUE));
      end
    end
  end

  // LOCK SEARCH
  vy_link_lock u_lock (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .search_i     (searching),
      .restart_i    (searching && resync_i),
      .lane_enable_i(lane_enable_i),
      .orbit_i      (orbit_q),
      .header_i     (header),
      .header_good_i(header_good),
      .bcid_i       (header_bcid),
      .frame_end_i  (frame_end),
      .frame_good_i (frame_good),
      .q_o          (search_q),
      .decide_o     (decide),
      .lock_o       (lock_taken),
      .phase0_h_o   (lock_h),
      .bcid_o       (lock_bcid)
  );

  // LANES
  verdict_e [N_LANES-1:0] verdict;
  logic [N_LANES-1:0] take;

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    vy_link_lane u_lane (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .period_start_i     (phase_zero_q),
        .open_i             (open),
        .period_start_next_i(phase_zero_d),
        .open_next_i        (open_next),
        .due_i              (due_q),
        .due_row_i          (due_row_q),
        .verdict_load_i     (verdict_load),
        .enable_i           (lane_enable_i[lane]),
        .slot_i             (slot_i),
        .expected_bcid_i    (expected),
        .header_i           (header[lane]),
        .header_ok_i        (rx_i[lane].header_ok),
        .header_slot_i      (rx_i[lane].slot),
        .bcid_i             (header_bcid[lane]),
        .frame_end_i        (frame_end[lane]),
        .length_error_i     (rx_i[lane].length_error),
        .crc_error_i        (rx_i[lane].crc_error),
        .overflow_i         (rx_i[lane].overflow),
        .head_valid_i       (head_valid[lane]),
        .head_row_i         (rx_i[lane].head_row),
        .take_o             (take[lane]),
        .verdict_o          (verdict[lane])
    );

    assign rx_o[lane].take = take[lane];
    assign rx_o[lane].cancel = cancel_q;
    assign rx_o[lane].due = due_q;
    assign rx_o[lane].due_row = due_row_q;
  end

  // FRAME STORE
  logic read_start;
  logic read_en;
  logic read_more;
  row_t read_row;
  logic read_bank;
  logic read_busy_q;
  row_t read_row_q;
  logic read_bank_q;
  logic read_valid_q;
  row_t read_valid_row_q;
  tower_row_t store_rdata;

  assign read_start = arrival_q && phase_q == phase_t'(PERIOD_READ0);
  assign read_en = read_start || read_busy_q;
  assign read_row = read_start ? '0 : read_row_q;
  assign read_bank = read_start ? write_bank_q : read_bank_q;
  assign read_more = read_en && read_row != LAST_ROW;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q <= 1'b0;
      read_row_q <= '0;
      read_bank_q <= 1'b0;
      read_valid_q <= 1'b0;
      read_valid_row_q <= '0;
    end else begin
      read_busy_q  <= read_more;
      read_valid_q <= read_en;
      // The count stops at the last row instead of wrapping to row 0.
      if (read_more) begin
        read_row_q <= read_row + 1'b1;
      end
      if (read_en) begin
        read_bank_q <= read_bank;
        read_valid_row_q <= read_row;
      end
    end
  end

  vy_link_store u_store (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (due_q),
      .wr_bank_i(write_bank_q),
      .wr_row_i (due_row_q),
      .wr_data_i(tower_row_t'(head_data)),
      .rd_en_i  (read_en),
      .rd_bank_i(read_bank),
      .rd_row_i (read_row),
      .rd_data_o(store_rdata)
  );

  // STORE WRITE COPY
  // A lane whose due row is not at its FIFO head has no word for the row, and
  // the copy carries zero for it instead of the stale head word in the store.
  logic store_write_valid_q;
  row_t store_write_row_q;
  tower_row_t store_write_towers_q;
  logic [N_LANES-1:0] word_due;
  logic [N_LANES-1:0][WORD_W-1:0] write_words;

  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      word_due[l] = head_valid[l] && rx_i[l].head_row == due_row_q;
      write_words[l] = word_due[l] ? head_data[l] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_write_valid_q <= 1'b0;
    end else begin
      store_write_valid_q <= due_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (due_q) begin
      store_write_row_q <= due_row_q;
      store_write_towers_q <= tower_row_t'(write_words);
    end
  end

  assign store_write_o.valid = store_write_valid_q;
  assign store_write_o.row = store_write_row_q;
  assign store_write_o.towers = store_write_towers_q;

  // VERDICT SUMMARY
  logic [N_LANES-1:0][WORD_W-1:0] good_mask;
  quality_t quality_d;

  always_comb begin
    quality_d = '0;
    for (int l = 0; l < N_LANES; l++) begin
      good_mask[l] = {WORD_W{verdict[l] == VERDICT_GOOD}};
      quality_d.lanes[l] = verdict[l] != VERDICT_GOOD;
      if (verdict[l] inside {VERDICT_LENGTH, VERDICT_HEADER, VERDICT_CRC, VERDICT_OVERFLOW,
                             VERDICT_LATE}) begin
        quality_d.flags[QF_LANE_ERROR] = 1'b1;
      end
      if (verdict[l] == VERDICT_LATE) begin
        quality_d.flags[QF_LATE] = 1'b1;
      end
      if (verdict[l] == VERDICT_CRC) begin
        quality_d.flags[QF_CRC] = 1'b1;
      end
      if (verdict[l] == VERDICT_HEADER) begin
        quality_d.flags[QF_HEADER] = 1'b1;
      end
      if (verdict[l] == VERDICT_LENGTH) begin
        quality_d.flags[QF_LENGTH] = 1'b1;
      end
      if (verdict[l] == VERDICT_OVERFLOW) begin
        quality_d.flags[QF_OVERFLOW] = 1'b1;
      end
    end
  end

  // RELEASE
  logic release_first;
  bcid_t release_bcid_q;
  logic release_last;
  logic out_valid_q;
  logic out_first_q;
  logic out_last_q;
  row_t out_row_q;
  tower_row_t out_towers_q;
  bcid_t out_bcid_q;
  logic [EVNUM_W-1:0] out_event_num_q;
  logic out_bank_q;
  logic [EVNUM_W-1:0] event_count_q;
  quality_t quality_q;
  logic stats_valid_q;

  assign release_first = read_valid_q && read_valid_row_q == '0;
  assign release_last  = read_valid_q && read_valid_row_q == LAST_ROW;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_bcid_q <= '0;
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_last_q <= 1'b0;
      out_row_q <= '0;
      out_bcid_q <= '0;
      out_event_num_q <= '0;
      out_bank_q <= 1'b0;
      event_count_q <= '0;
      quality_q <= '0;
      stats_valid_q <= 1'b0;
    end else begin
      if (verdict_load) begin
        release_bcid_q <= expected_q;
      end

      out_valid_q   <= read_valid_q;
      out_first_q   <= release_first;
      out_last_q    <= release_last;
      stats_valid_q <= release_first;
      if (read_valid_q) begin
        out_row_q <= read_valid_row_q;
      end
      // The bank is taken in the clock before row 0 leaves, so the tag starts
      // at a flop like every other output.
      if (release_first) begin
        out_bcid_q <= release_bcid_q;
        out_event_num_q <= event_count_q;
        out_bank_q <= active_bank_i;
        event_count_q <= event_count_q + 1'b1;
        quality_q <= quality_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      out_towers_q <= tower_row_t'(store_rdata & good_mask);
    end
  end

  assign row_ctl_o.valid = out_valid_q;
  assign row_ctl_o.first = out_first_q;
  assign row_ctl_o.last = out_last_q;
  assign row_ctl_o.row = out_row_q;
  assign row_ctl_o.tag.bcid = out_bcid_q;
  assign row_ctl_o.tag.event_num = out_event_num_q;
  assign row_ctl_o.tag.bank = out_bank_q;
  assign row_towers_o = out_towers_q;
  assign quality_o = quality_q;
  assign release_busy = arrival_q || read_busy_q || read_valid_q || out_valid_q;

  always_comb begin
    link_stats_o.valid = stats_valid_q;
    for (int l = 0; l < N_LANES; l++) begin
      link_stats_o.verdict[l] = verdict[l];
    end
  end

  // ASSERTIONS
  logic [PHASE_W:0] release_sum;
  phase_t release_phase;
  row_t row_before;
  logic due_now;

  assign row_before = out_row_q - 1'b1;
  assign due_now = arrival_q && phase_q >= phase_t'(PERIOD_ROW0_DUE)
      && phase_q <= phase_t'(PERIOD_ROW_LAST_DUE);

  assign release_sum = (PHASE_W + 1)'(PERIOD_RELEASE) + (PHASE_W + 1)'(out_row_q);
  assign release_phase = phase_t'((release_sum >= (PHASE_W + 1)'(EVENT_CLKS))
      ? release_sum - (PHASE_W + 1)'(EVENT_CLKS) : release_sum);

  // Timebase of the package against the logic of this unit
  `VY_ASSERT_INIT(a_header_in_period, ON_TIME_EARLY == PERIOD_LEAD + RX_DELAY)
  `VY_ASSERT_INIT(a_budget_in_span, JITTER_MAX + SKEW_MAX <= LOCK_SPAN)
  `VY_ASSERT_INIT(a_span_on_time, LOCK_SPAN <= ON_TIME_EARLY && LOCK_SPAN <= ON_TIME_LATE)
  `VY_ASSERT_INIT(a_row0_after_skew, PERIOD_ROW0_DUE == PERIOD_LEAD + ON_TIME_LATE + RX_DELAY + 1)
  `VY_ASSERT_INIT(a_trailer_at_verdict,
                  PERIOD_LEAD + PHASE_TRAILER + ON_TIME_LATE + RX_DELAY == PERIOD_VERDICT_LOAD)
  `VY_ASSERT_INIT(a_rows_before_verdict, PERIOD_ROW_LAST_DUE < PERIOD_VERDICT_LOAD)
  `VY_ASSERT_INIT(a_verdict_phase, PERIOD_VERDICT_LOAD + 1 == PERIOD_VERDICT)
  `VY_ASSERT_INIT(a_release_phase_read, PERIOD_READ0 + 2 == PERIOD_RELEASE)
  `VY_ASSERT_INIT(a_release_after_rows, PERIOD_READ0 > PERIOD_ROW_LAST_DUE)
  `VY_ASSERT_INIT(a_release_ends_next_period, PERIOD_RELEASE + N_ROWS - 1 < 2 * EVENT_CLKS)
  `VY_ASSERT_INIT(a_bank_reuse, PERIOD_READ0 + N_ROWS - 1 < 2 * EVENT_CLKS + PERIOD_ROW0_DUE)
  `VY_ASSERT_INIT(a_rows_within_event, N_ROWS <= EVENT_CLKS)
  `VY_ASSERT_INIT(a_rows_fill_row_w, N_ROWS <= (1 << ROW_W))

  `VY_ASSERT(a_phase_zero_copy, phase_zero_q == (phase_q == '0))
  `VY_ASSERT(a_status_copy, locked_o == (state_q == ALIGN_RUN) && searching_o == searching)
  `VY_ASSERT(a_due_copy, due_q == due_now)
  `VY_ASSERT(a_due_row_copy, due_q |-> due_row_q == row_t'(phase_q - phase_t'(PERIOD_ROW0_DUE)))
  `VY_ASSERT(a_open_expected, open |-> open_expected_q)
  `VY_ASSERT(a_cancel_after_no_start, cancel_q |-> $past(phase_zero_q) && !arrival_q)
  `VY_ASSERT(a_first_copy, row_ctl_o.first == (out_valid_q && out_row_q == '0))
  `VY_ASSERT(a_last_copy, row_ctl_o.last == (out_valid_q && out_row_q == LAST_ROW))
  `VY_ASSERT(a_bank_held, row_ctl_o.valid && !row_ctl_o.first |-> $stable(row_ctl_o.tag.bank))
  `VY_ASSERT(a_release_phase, row_ctl_o.valid |-> phase_q == release_phase)
  `VY_ASSERT(a_release_after_start, event_start |-> ##PERIOD_RELEASE row_ctl_o.first)
  `VY_ASSERT(a_release_only_after_read, row_ctl_o.first |-> $past(read_start, 2))
  `VY_ASSERT(a_rows_consecutive, row_ctl_o.valid && !row_ctl_o.last |=> row_ctl_o.valid)
  `VY_ASSERT(a_rows_in_order, out_valid_q && out_row_q != '0 |-> $past(out_row_q) == row_before)
  `VY_ASSERT(a_one_stats_per_event, link_stats_o.valid == row_ctl_o.first)
  `VY_ASSERT(a_store_write_after_due, store_write_o.valid == $past(due_q))
  `VY_ASSERT(a_store_write_row, store_write_o.valid |-> store_write_o.row == $past(due_row_q))
  `VY_ASSERT(a_store_write_words, store_write_o.valid |-> store_write_o.towers == $past
                                  (tower_row_t'(write_words)))
  `VY_ASSERT(a_quality_stable, row_ctl_o.valid && !row_ctl_o.first |-> $stable(quality_o))
  `VY_ASSERT(a_locked_until_stop, locked_o && !(phase_zero_q && stop_request) |=> locked_o)
  `VY_ASSERT(a_fifos_empty_at_period_start, phase_zero_q && !cancel_q |-> head_valid == '0)
  `VY_ASSERT(a_expected_below_orbit, state_q == ALIGN_RUN |-> expected_q < orbit_q)
  `VY_ASSERT(a_next_below_orbit, locked_o || state_q == ALIGN_ARMED |-> expected_next_q < orbit_q)
  `VY_ASSERT(a_no_event_while_searching, searching |-> !arrival_q && !release_busy)
  `VY_ASSERT_KNOWN(a_outputs_known, {row_ctl_o.valid, link_stats_o.valid, locked_o, searching_o})
  `VY_COVER(c_lock, lock_now)
  `VY_COVER(c_lock_retry, state_q == ALIGN_SEARCH && decide && !lock_taken)
  `VY_COVER(c_drain_done, state_q == ALIGN_DRAIN && !release_busy)
  `VY_COVER(c_lane_late, link_stats_o.valid && quality_o.flags[QF_LATE])
  `VY_COVER(c_lane_crc, link_stats_o.valid && quality_o.flags[QF_CRC])

endmodule
