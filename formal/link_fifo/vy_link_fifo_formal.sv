// Proof harness: no input on a lane can overflow its skew FIFO.
module vy_link_fifo_formal
  import vy_pkg::*;
  import vy_link_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       s_tvalid_i,
    input logic         [ WORD_W-1:0] s_tdata_i,
    input logic                       s_tlast_i,
    input rx_to_align_t [N_LANES-1:0] rx_other_i,
    input logic                       run_i,
    input logic                       resync_i,
    input logic         [N_LANES-1:0] lane_enable_i,
    input logic         [ SLOT_W-1:0] slot_i,
    input bcid_t                      orbit_i,
    input logic                       init_done_i,
    input logic                       active_bank_i
);

  localparam int unsigned DEPTH = SKEW_FIFO_DEPTH;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned ROW_LAST_DUE = PERIOD_ROW0_DUE + N_ROWS - 1;  // 76
  localparam int unsigned ROWS_HELD_MAX = PERIOD_ROW0_DUE;  // rows 0 to 12 wait for period phase 13

  // LANE 0 RECEIVER AND THE ALIGNER
  // Lane 0 has its real receiver. The other lanes and the lock search are
  // free, so the proof holds whatever they do.
  rx_to_align_t rx0;
  rx_to_align_t [N_LANES-1:0] rx;
  align_to_rx_t [N_LANES-1:0] align;
  logic tready;
  logic locked;
  logic searching;
  row_ctl_t row_ctl;
  tower_row_t row_towers;
  quality_t quality;
  link_stats_t link_stats;

  vy_link_rx #(
      .LANE(0)
  ) u_rx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .s_tvalid_i(s_tvalid_i),
      .s_tready_o(tready),
      .s_tdata_i (s_tdata_i),
      .s_tlast_i (s_tlast_i),
      .align_i   (align[0]),
      .rx_o      (rx0)
  );

  always_comb begin
    rx = rx_other_i;
    rx[0] = rx0;
  end

  `include "vy_aligner_instance.svh"

  // STATE UNDER PROOF
  logic arrival;
  phase_t phase;
  align_state_e state;
  lane_state_t lane;
  logic keep;
  parse_e parse;
  logic [INDEX_W-1:0] index;
  logic [DEPTH-1:0] used;
  logic [COUNT_W-1:0] count;
  row_t mem_row[DEPTH];
  logic cancel;

  assign arrival = u_aligner.arrival_q;
  assign phase = u_aligner.phase_q;
  assign state = u_aligner.state_q;
  assign lane = u_aligner.g_lane[0].u_lane.state_q;
  assign keep = u_rx.keep_q;
  assign parse = u_rx.parse_q;
  assign index = u_rx.index_q;
  assign used = u_rx.u_fifo.used_q;
  assign cancel = align[0].cancel;

  always_comb begin
    count = '0;
    for (int i = 0; i < DEPTH; i++) begin
      count = count + COUNT_W'(used[i]);
    end
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_mem
    assign mem_row[i] = u_rx.u_fifo.mem_q[i][FIFO_ENTRY_W-1-:ROW_W];
  end

  // DERIVED TERMS
  // in_event: a period that carries an event, after its period start.
  // in_due: a period that carries an event, from phase 1 to the last due row.
  // kept_rows: the frame in the receiver is the event's and has rows to come.
  // In the clock after a header the receiver decides afresh, so keep_q is stale.
  // cancel: the clock after a period start whose take started no event, in which
  // the receiver may hold row 0 of that frame and flushes it.
  // Row sums are compared in 32 bits, because row 63 plus one wraps to row 0
  // in a row_t and would admit states that no input reaches.
  logic in_event;
  logic in_due;
  logic kept_rows;
  row_t due_first;
  row_t next_row;
  row_t head_row;
  logic [DEPTH-1:0] rows_in_order;

  assign in_event = arrival && phase != '0;
  assign in_due = arrival && phase >= phase_t'(1) && phase <= phase_t'(ROW_LAST_DUE);
  assign kept_rows = !u_rx.header_q && keep && parse == PARSE_BODY && index <= INDEX_W'(N_ROWS);
  assign due_first = (phase >= phase_t'(PERIOD_ROW0_DUE))
      ? row_t'(phase - phase_t'(PERIOD_ROW0_DUE)) : '0;
  assign next_row = row_t'(index - 1'b1);
  assign head_row = mem_row[0];

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      rows_in_order[i] = !used[i] || (32'(mem_row[i]) == 32'(head_row) + i);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && !first_q) begin
      a_no_overflow : assert (!u_rx.overflow);
      a_never_full : assert (!u_rx.fifo_full);

      // FIFO content against the event timebase
      a_count_bound : assert (count <= COUNT_W'(ROWS_HELD_MAX));
      a_empty_outside_rows : assert (in_due || count == '0 || (cancel && count == COUNT_W'(1)));
      a_count_before_due :
      assert (!in_due || phase > phase_t'(PERIOD_ROW0_DUE) || 32'(count) <= 32'(phase));
      a_head_is_due : assert (count == '0 || head_row == due_first);
      a_used_contiguous : assert ((used & (used + 1'b1)) == '0);
      a_cancel_outside_rows : assert (!cancel || !in_event);
      a_rows_in_order : assert (rows_in_order == '1);
      a_rows_end : assert (count == '0 || 32'(head_row) + 32'(count) <= N_ROWS);

      // Receiver frame against the FIFO
      a_kept_in_event : assert (!kept_rows || in_due || cancel);
      a_kept_next_row : assert (!kept_rows || 32'(next_row) == 32'(due_first) + 32'(count));
      a_late_empty : assert (!in_event || !lane.late || (count == '0 && !keep));
      a_held_has_frame :
      assert (!in_event || !(kept_rows || count != '0) || (lane.has_frame && !lane.late));
      a_framed_after_due :
      assert (!in_event || phase <= phase_t'(PERIOD_ROW0_DUE) || lane.has_frame || lane.late);
      a_header_index : assert (!u_rx.header_q || parse != PARSE_BODY || index == INDEX_W'(1));
      a_body_index :
      assert (parse != PARSE_BODY || (index >= INDEX_W'(1) && index <= INDEX_W'(FRAME_WORDS - 1)));
      a_parse_valid : assert (parse inside {PARSE_HEADER, PARSE_BODY, PARSE_HUNT});

      // Aligner timebase
      a_arrival_run : assert (!arrival || state == ALIGN_RUN);
      a_phase_range : assert (phase <= phase_t'(PHASE_LAST));
      a_phase_zero : assert (u_aligner.phase_zero_q == (phase == '0));

      // Reachability
      c_fifo_most_rows : cover (count == COUNT_W'(ROWS_HELD_MAX));
      c_cancel_row : cover (cancel && count != '0);
    end
  end

endmodule
