// Arrival tracking and verdict of one lane for the event of each period.
`include "vy_assert.svh"

module vy_link_lane
  import vy_pkg::*;
  import vy_link_pkg::*;
(
    input  logic                  clk_i,
    // The assertion macros sample the reset in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  period_start_i,
    input  logic                  open_i,
    input  logic                  period_start_next_i,
    input  logic                  open_next_i,
    input  logic                  due_i,
    input  row_t                  due_row_i,
    input  logic                  verdict_load_i,
    input  logic                  enable_i,
    input  logic     [SLOT_W-1:0] slot_i,
    input  bcid_t                 expected_bcid_i,
    input  logic                  header_i,
    input  logic                  header_ok_i,
    input  logic     [SLOT_W-1:0] header_slot_i,
    input  bcid_t                 bcid_i,
    input  logic                  frame_end_i,
    input  logic                  length_error_i,
    input  logic                  crc_error_i,
    input  logic                  overflow_i,
    input  logic                  head_valid_i,
    input  row_t                  head_row_i,
    output logic                  take_o,
    output verdict_e              verdict_o
);

  lane_state_t state_q;
  lane_state_t base;
  lane_state_t next;
  logic on_time;
  logic drop;
  verdict_e verdict_d;
  verdict_e verdict_q;

  // Every header event of a period belongs to that period's event, and the
  // state starts empty at the period start.
  assign base = period_start_i ? '0 : state_q;
  assign on_time = head_valid_i && head_row_i == due_row_i;

  // DUE ROW
  // The receiver pops or flushes at the due row by the same test.
  assign drop = due_i && !base.late && !on_time;

  // NEXT STATE
  // A one-word frame reports its header and its end in the same clock, so
  // the header is applied first.
  always_comb begin
    next = base;

    if (header_i) begin
      next.in_frame = open_i && !base.has_frame;
      if (open_i && !base.has_frame) begin
        next.has_frame = 1'b1;
        next.header_error = !header_ok_i || bcid_i != expected_bcid_i;
        next.slot = header_slot_i;
      end
    end

    if (frame_end_i && next.in_frame) begin
      next.in_frame = 1'b0;
      next.complete = 1'b1;
      next.length_error = length_error_i;
      next.crc_error = crc_error_i;
    end

    if (overflow_i && open_i) begin
      next.overflow = 1'b1;
    end

    if (drop) begin
      next.late = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else begin
      state_q <= next;
    end
  end

  // TAKE
  // The receiver applies take in the clock it arrives, so the decision for
  // the next clock is registered here. At a period start it assumes that the
  // event starts, and the aligner cancels the frame in the clock after if not.
  logic take_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= 1'b0;
    end else begin
      take_q <= open_next_i && (period_start_next_i || (!next.has_frame && !next.late));
    end
  end

  assign take_o = take_q;

  // VERDICT
  // SLOT is compared here rather than at the header, so that a write while
  // locked applies to every lane of an event alike.
  logic slot_error;

  assign slot_error = next.has_frame && next.slot != slot_i;

  always_comb begin
    if (!enable_i) begin
      verdict_d = VERDICT_DISABLED;
    end else if (next.length_error) begin
      verdict_d = VERDICT_LENGTH;
    end else if (next.header_error || slot_error) begin
      verdict_d = VERDICT_HEADER;
    end else if (next.complete && next.crc_error) begin
      verdict_d = VERDICT_CRC;
    end else if (next.overflow) begin
      verdict_d = VERDICT_OVERFLOW;
    end else if (next.late || !next.has_frame || !next.complete) begin
      verdict_d = VERDICT_LATE;
    end else begin
      verdict_d = VERDICT_GOOD;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_q <= VERDICT_LATE;
    end else if (verdict_load_i) begin
      verdict_q <= verdict_d;
    end
  end

  assign verdict_o = verdict_q;

  // ASSERTIONS
  logic take_now;

  assign take_now = open_i && !base.has_frame && !base.late;

  `VY_ASSERT(a_due_in_event, due_i |-> open_i)
  `VY_ASSERT(a_complete_has_frame, state_q.complete |-> state_q.has_frame)
  `VY_ASSERT(a_take_in_period, !period_start_i |-> take_o == take_now)
  `VY_ASSERT(a_take_at_start, period_start_i && take_now |-> take_o)
  `VY_ASSERT(a_late_fifo_empty, due_i && base.late |-> !head_valid_i)
  `VY_ASSERT_KNOWN(a_take_known, take_o)

endmodule
