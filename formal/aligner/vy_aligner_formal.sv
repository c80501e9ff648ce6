// Proof harness for the aligner's event timing and release.
module vy_aligner_formal
  import vy_pkg::*;
  import vy_link_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input rx_to_align_t [N_LANES-1:0] rx_i,
    input logic                       run_i,
    input logic                       resync_i,
    input logic         [N_LANES-1:0] lane_enable_i,
    input logic         [ SLOT_W-1:0] slot_i,
    input bcid_t                      orbit_i,
    input logic                       init_done_i,
    input logic                       active_bank_i
);

  localparam logic [7:0] AGE_NONE = 8'hFF;
  localparam int unsigned ROW_LAST = N_ROWS - 1;
  localparam int unsigned RELEASE_LAST = PERIOD_RELEASE + ROW_LAST;  // 142
  localparam int unsigned DRAIN_LAST = RELEASE_LAST + 1;  // 143
  localparam int unsigned ROW_LAST_DUE = PERIOD_ROW0_DUE + ROW_LAST;  // 76

  rx_to_align_t [N_LANES-1:0] rx;
  align_to_rx_t [N_LANES-1:0] align;
  logic locked;
  logic searching;
  row_ctl_t row_ctl;
  tower_row_t row_towers;
  quality_t quality;
  link_stats_t link_stats;

  assign rx = rx_i;

  `include "vy_aligner_instance.svh"

  // EVENT AGES
  // Clocks since the last event start and since the one before, saturating.
  // An event starts at its period start, so row r of it must leave exactly
  // when its age is 79 + r.
  logic event_start;
  align_state_e state;
  phase_t phase;
  logic [7:0] age0_q;
  logic [7:0] age1_q;

  assign event_start = u_aligner.event_start;
  assign state = u_aligner.state_q;
  assign phase = u_aligner.phase_q;

  function automatic logic [7:0] age_step(input logic [7:0] age);
    return (age == AGE_NONE) ? AGE_NONE : age + 1'b1;
  endfunction

  function automatic logic age_in(input logic [7:0] age, input int unsigned low,
                                  input int unsigned high);
    return age >= 8'(low) && age <= 8'(high);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age0_q <= AGE_NONE;
      age1_q <= AGE_NONE;
    end else if (event_start) begin
      age0_q <= 8'd1;
      age1_q <= age_step(age0_q);
    end else begin
      age0_q <= age_step(age0_q);
      age1_q <= age_step(age1_q);
    end
  end

  // EXPECTED RELEASE
  logic release0;
  logic release1;
  logic [7:0] release_age;
  logic read0;
  logic read1;
  logic [7:0] read_age;
  logic fetch0;
  logic fetch1;
  logic [7:0] fetch_age;
  logic [7:0] age1_floor;
  logic [8:0] release_sum;
  phase_t release_phase;

  assign release0 = age_in(age0_q, PERIOD_RELEASE, RELEASE_LAST);
  assign release1 = age_in(age1_q, PERIOD_RELEASE, RELEASE_LAST);
  assign release_age = release0 ? age0_q : age1_q;
  assign read0 = age_in(age0_q, PERIOD_READ0 + 1, PERIOD_READ0 + ROW_LAST);
  assign read1 = age_in(age1_q, PERIOD_READ0 + 1, PERIOD_READ0 + ROW_LAST);
  assign read_age = read0 ? age0_q : age1_q;
  assign fetch0 = age_in(age0_q, PERIOD_READ0 + 1, PERIOD_READ0 + ROW_LAST + 1);
  assign fetch1 = age_in(age1_q, PERIOD_READ0 + 1, PERIOD_READ0 + ROW_LAST + 1);
  assign fetch_age = fetch0 ? age0_q : age1_q;
  assign age1_floor = (age0_q >= AGE_NONE - 8'(EVENT_CLKS)) ? AGE_NONE : age0_q + 8'(EVENT_CLKS);
  assign release_sum = 9'(PERIOD_RELEASE) + 9'(row_ctl.row);
  assign release_phase = phase_t'((release_sum >= 9'(EVENT_CLKS)) ? release_sum - 9'(EVENT_CLKS)
                                                                  : release_sum);

  // LOCKED HISTORY
  logic keep_locked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_locked_q <= 1'b0;
    end else begin
      keep_locked_q <= locked && !(u_aligner.phase_zero_q && u_aligner.stop_request);
    end
  end

  // BANK AND RECEIVER CONTROL HISTORY
  // The bank active in the clock before, the bank of the row before, and
  // whether the last clock was a period start whose take started no event.
  logic bank_before_q;
  logic tag_bank_q;
  logic cancel_due_q;
  lane_state_t lane0;

  assign lane0 = u_aligner.g_lane[0].u_lane.state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_before_q <= 1'b0;
      tag_bank_q <= 1'b0;
      cancel_due_q <= 1'b0;
    end else begin
      bank_before_q <= active_bank_i;
      tag_bank_q <= row_ctl.tag.bank;
      cancel_due_q <= u_aligner.phase_zero_q && align[0].take && !event_start;
    end
  end

  // FRAME STORE BANKS
  // The bank that the event of each age writes, taken at its start. Its rows
  // are written at ages 13 to 76 and read at ages 77 to 140, and the next
  // event writes the other bank, so a read that finds the bank and row of its
  // own event reads what that event wrote.
  logic bank0_q;
  logic bank1_q;
  logic store_read0;
  logic store_read1;
  logic store_read_bank;
  logic [7:0] store_read_age;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank0_q <= 1'b0;
      bank1_q <= 1'b0;
    end else if (event_start) begin
      bank0_q <= !u_aligner.write_bank_q;
      bank1_q <= bank0_q;
    end
  end

  assign store_read0 = age_in(age0_q, PERIOD_READ0, PERIOD_READ0 + ROW_LAST);
  assign store_read1 = age_in(age1_q, PERIOD_READ0, PERIOD_READ0 + ROW_LAST);
  assign store_read_bank = store_read0 ? bank0_q : bank1_q;
  assign store_read_age = store_read0 ? age0_q : age1_q;

  // PROPERTIES
  logic row_index_ok;
  logic run_ages_ok;
  logic drain_ages_ok;
  logic read_row_ok;
  logic fetch_row_ok;
  logic store_read_row_ok;
  logic due_now;
  row_t due_row_now;
  logic take_now;
  logic lanes_alike;

  assign row_index_ok = row_ctl.row == row_t'(release_age - 8'(PERIOD_RELEASE));
  assign run_ages_ok = age0_q >= 8'd1 && age0_q <= 8'(EVENT_CLKS)
      && phase == phase_t'((age0_q == 8'(EVENT_CLKS)) ? 8'd0 : age0_q);
  assign drain_ages_ok = age0_q > 8'(EVENT_CLKS) && age0_q <= 8'(DRAIN_LAST)
      && phase == phase_t'(age0_q - 8'(EVENT_CLKS));
  assign read_row_ok = u_aligner.read_row_q == row_t'(read_age - 8'(PERIOD_READ0));
  assign fetch_row_ok = u_aligner.read_valid_row_q == row_t'(fetch_age - 8'(PERIOD_READ0 + 1));
  assign store_read_row_ok = u_aligner.read_row == row_t'(store_read_age - 8'(PERIOD_READ0));
  assign due_now = u_aligner.arrival_q && phase >= phase_t'(PERIOD_ROW0_DUE)
      && phase <= phase_t'(ROW_LAST_DUE);
  assign due_row_now = row_t'(phase - phase_t'(PERIOD_ROW0_DUE));
  assign take_now = u_aligner.arrival_q && !lane0.has_frame && !lane0.late;
  assign lanes_alike = align[N_LANES-1].cancel == align[0].cancel
      && align[N_LANES-1].due == align[0].due && align[N_LANES-1].due_row == align[0].due_row;

  always_comb begin
    if (rst_ni && !first_q) begin
      // Release
      a_rows_when_due : assert (row_ctl.valid == (release0 || release1));
      a_row_index : assert (!row_ctl.valid || row_index_ok);
      a_row_phase : assert (!row_ctl.valid || phase == release_phase);
      a_first_row : assert (row_ctl.first == (row_ctl.valid && row_ctl.row == '0));
      a_last_row : assert (row_ctl.last == (row_ctl.valid && row_ctl.row == row_t'(ROW_LAST)));
      a_one_stats : assert (link_stats.valid == row_ctl.first);
      a_starts_apart : assert (!event_start || age0_q >= 8'(EVENT_CLKS));
      a_locked_stable : assert (!keep_locked_q || locked);
      a_locked_state : assert (locked == (state == ALIGN_RUN));
      a_searching_state : assert (searching == (state inside {ALIGN_SEARCH, ALIGN_ARMED}));

      // Bank of the clock before row 0, repeated on every later row
      a_bank_row0 : assert (!row_ctl.first || row_ctl.tag.bank == bank_before_q);
      a_bank_held : assert (!row_ctl.valid || row_ctl.first || row_ctl.tag.bank == tag_bank_q);

      // Receiver control, the same for every lane
      a_due : assert (align[0].due == due_now);
      a_due_row : assert (!align[0].due || align[0].due_row == due_row_now);
      a_take_at_start : assert (!event_start || align[0].take);
      a_take_in_period : assert (u_aligner.phase_zero_q || align[0].take == take_now);
      a_cancel : assert (align[0].cancel == cancel_due_q);
      a_lanes_alike : assert (lanes_alike);

      // Frame store, every read in the bank and row of its own event
      a_store_write_bank : assert (age0_q == AGE_NONE || u_aligner.write_bank_q == bank0_q);
      a_store_banks_apart : assert (age1_q == AGE_NONE || bank1_q != bank0_q);
      a_store_reads : assert (u_aligner.read_en == (store_read0 || store_read1));
      a_store_read_bank : assert (!u_aligner.read_en || u_aligner.read_bank == store_read_bank);
      a_store_read_row : assert (!u_aligner.read_en || store_read_row_ok);

      // Invariants that make the proof inductive
      a_phase_range : assert (phase <= phase_t'(PHASE_LAST));
      a_phase_zero : assert (u_aligner.phase_zero_q == (phase == '0));
      a_arrival : assert (u_aligner.arrival_q == (age0_q <= 8'(EVENT_CLKS)));
      a_ages_apart : assert (age1_q == AGE_NONE || age1_q >= age1_floor);
      a_run_ages : assert (state != ALIGN_RUN || run_ages_ok);
      a_drain_ages : assert (state != ALIGN_DRAIN || drain_ages_ok);
      a_idle_ages : assert (state inside {ALIGN_RUN, ALIGN_DRAIN} || age0_q > 8'(DRAIN_LAST));
      a_state_valid : assert (state <= ALIGN_DRAIN);
      a_read_busy : assert (u_aligner.read_busy_q == (read0 || read1));
      a_read_row : assert (!u_aligner.read_busy_q || read_row_ok);
      a_read_bank :
      assert (!u_aligner.read_busy_q || u_aligner.read_bank_q == (read0 ? bank0_q : bank1_q));
      a_read_valid : assert (u_aligner.read_valid_q == (fetch0 || fetch1));
      a_read_valid_row : assert (!u_aligner.read_valid_q || fetch_row_ok);

      // Reachability
      c_release_starts : cover (row_ctl.first);
      c_drain : cover (state == ALIGN_DRAIN && row_ctl.valid);
      c_cancel : cover (align[0].cancel);
    end
  end

endmodule
