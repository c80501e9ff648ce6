// Link receiver of one lane: frame parse, CRC-32, header checks and skew FIFO.
`include "vy_assert.svh"

module vy_link_rx
  import vy_pkg::*;
  import vy_link_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic                      clk_i,
    // The assertion macros sample the reset in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      s_tvalid_i,
    output logic                      s_tready_o,
    input  logic         [WORD_W-1:0] s_tdata_i,
    input  logic                      s_tlast_i,
    input  align_to_rx_t              align_i,
    output rx_to_align_t              rx_o
);

  // READY
  logic ready_q;
  logic accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign s_tready_o = ready_q;
  assign accept = s_tvalid_i && ready_q;

  // INPUT REGISTER
  logic word_valid_q;
  logic word_last_q;
  logic [WORD_W-1:0] word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_last_q  <= 1'b0;
    end else begin
      word_valid_q <= accept;
      word_last_q  <= accept && s_tlast_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      word_q <= s_tdata_i;
    end
  end

  // FRAME PARSE
  parse_e parse_q;
  parse_e parse_d;
  logic [INDEX_W-1:0] index_q;
  logic [INDEX_W-1:0] index_d;
  logic [CRC_W-1:0] crc_q;
  logic [CRC_W-1:0] crc_d;
  // The reserved header bits are not checked.
  /* verilator lint_off UNUSEDSIGNAL */
  header_t header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic is_header;
  logic is_body;
  logic is_trailer;
  logic is_row;
  logic marker_ok;
  logic lane_ok;
  logic frame_end;
  logic length_error;
  logic crc_error;

  assign header = header_t'(word_q);
  assign is_header = word_valid_q && parse_q == PARSE_HEADER;
  assign is_body = word_valid_q && parse_q == PARSE_BODY;
  assign is_trailer = is_body && index_q == INDEX_TRAILER;
  assign is_row = is_body && !is_trailer;
  assign marker_ok = header.marker == HEADER_MARKER;
  assign lane_ok = header.lane == lane_t'(LANE);

  // A frame ends at tlast, or at the trailer word without it, after which the
  // parse hunts for the next tlast. A frame with a wrong marker is parsed for
  // its length like any other, and its rows stay out of the FIFO.
  assign frame_end = (is_header || is_body) && (word_last_q || is_trailer);
  assign length_error = !(is_trailer && word_last_q);
  assign crc_error = is_trailer && (word_q != ~crc_q);

  always_comb begin
    parse_d = parse_q;
    index_d = index_q;
    crc_d   = crc32_word(crc_q, word_q);
    if (word_valid_q) begin
      unique case (parse_q)
        PARSE_HEADER: begin
          index_d = INDEX_W'(1);
          if (!word_last_q) begin
            parse_d = PARSE_BODY;
          end
        end
        PARSE_BODY: begin
          index_d = index_q + 1'b1;
          if (word_last_q) begin
            parse_d = PARSE_HEADER;
          end else if (is_trailer) begin
            parse_d = PARSE_HUNT;
          end
        end
        PARSE_HUNT: begin
          if (word_last_q) begin
            parse_d = PARSE_HEADER;
          end
        end
        default: parse_d = PARSE_HEADER;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parse_q <= PARSE_HEADER;
      index_q <= '0;
    end else begin
      parse_q <= parse_d;
      index_q <= index_d;
    end
  end

  // The CRC register is set back to its initial value at every tlast, so a
  // header finds it ready and the step needs no select in front of it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= CRC_INIT;
    end else if (word_last_q) begin
      crc_q <= CRC_INIT;
    end else if (is_header || is_row) begin
      crc_q <= crc_d;
    end
  end

  // EVENTS TO THE ALIGNER
  logic header_q;
  logic header_ok_q;
  logic marker_ok_q;
  logic [SLOT_W-1:0] slot_q;
  bcid_t bcid_q;
  logic frame_end_q;
  logic length_error_q;
  logic crc_error_q;
  logic overflow_q;
  logic overflow;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_q       <= 1'b0;
      frame_end_q    <= 1'b0;
      length_error_q <= 1'b0;
      crc_error_q    <= 1'b0;
      overflow_q     <= 1'b0;
    end else begin
      header_q       <= is_header;
      frame_end_q    <= frame_end;
      length_error_q <= frame_end && length_error;
      crc_error_q    <= frame_end && crc_error;
      overflow_q     <= overflow;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_ok_q <= 1'b0;
      marker_ok_q <= 1'b0;
      slot_q      <= '0;
      bcid_q      <= '0;
    end else if (is_header) begin
      header_ok_q <= marker_ok && lane_ok;
      marker_ok_q <= marker_ok;
      slot_q      <= header.slot;
      bcid_q      <= header.bcid;
    end
  end

  // ROWS INTO THE SKEW FIFO
  // Row 0 sits in the input register in the clock its header is reported,
  // which is when the aligner's take decision on that header arrives.
  logic keep_q;
  logic keep;
  logic on_time;
  logic pop;
  logic drop;
  logic flush;
  logic push_request;
  logic fifo_push;
  logic fifo_full;
  logic fifo_valid;
  logic [FIFO_ENTRY_W-1:0] fifo_head;
  row_t head_row;

  // A late lane has an empty FIFO and takes no frame until the next event,
  // so the flushes of its later due rows change nothing.
  assign head_row = fifo_head[FIFO_ENTRY_W-1-:ROW_W];
  assign on_time = fifo_valid && head_row == align_i.due_row;
  assign pop = align_i.due && on_time;
  assign drop = align_i.due && !on_time;
  assign flush = drop || align_i.cancel;

  assign keep = (header_q ? align_i.take && marker_ok_q : keep_q) && !flush;
  assign push_request = is_row && !word_last_q && keep;
  assign fifo_push = push_request && (!fifo_full || pop);
  assign overflow = push_request && fifo_full && !pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_q <= 1'b0;
    end else begin
      keep_q <= keep;
    end
  end

  vy_link_fifo #(
      .DEPTH(SKEW_FIFO_DEPTH),
      .WIDTH(FIFO_ENTRY_W)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fifo_push),
      .wdata_i({row_t'(index_q - 1'b1), word_q}),
      .pop_i  (pop),
      .flush_i(flush),
      .valid_o(fifo_valid),
      .rdata_o(fifo_head),
      .full_o (fifo_full)
  );

  assign rx_o.header = header_q;
  assign rx_o.header_ok = header_ok_q;
  assign rx_o.slot = slot_q;
  assign rx_o.bcid = bcid_q;
  assign rx_o.frame_end = frame_end_q;
  assign rx_o.length_error = length_error_q;
  assign rx_o.crc_error = crc_error_q;
  assign rx_o.overflow = overflow_q;
  assign rx_o.head_valid = fifo_valid;
  assign rx_o.head_row = head_row;
  assign rx_o.head_data = fifo_head[WORD_W-1:0];

  // ASSERTIONS
  `VY_ASSERT_INIT(a_lane_in_range, LANE < N_LANES)
  `VY_ASSERT_INIT(a_index_holds_trailer, FRAME_WORDS <= (1 << INDEX_W))
  `VY_ASSERT_INIT(a_fifo_margin, PERIOD_ROW0_DUE < SKEW_FIFO_DEPTH)
  `VY_ASSERT(a_not_ready_in_reset, !rst_ni |-> !s_tready_o, clk_i, 1'b1)
  `VY_ASSERT_HANDSHAKE(a_lane_hold, s_tvalid_i, s_tready_o, {s_tdata_i, s_tlast_i})
  `VY_ASSERT(a_full_push_flags_overflow, push_request && fifo_full && !pop |=> rx_o.overflow)
  // The aligner takes a frame only from the period start of an event, one row
  // enters per clock and every due row from period phase 13 on pops or
  // flushes, so the FIFO never holds more than 13 rows whatever the lane
  // sends.
  `VY_ASSERT(a_fifo_rows_bound, !u_fifo.used_q[PERIOD_ROW0_DUE])
  `VY_ASSERT(a_no_overflow, !overflow)
  `VY_ASSERT(a_fifo_never_full, !fifo_full)
  `VY_ASSERT(a_cancel_outside_rows, align_i.cancel |-> !align_i.due)
  `VY_ASSERT(a_rows_in_order,
             fifo_push && rx_o.head_valid |-> row_t'(index_q - 1'b1) > rx_o.head_row)
  `VY_ASSERT_KNOWN(a_events_known, {rx_o.header, rx_o.frame_end, rx_o.overflow, rx_o.head_valid})
  `VY_ASSERT_KNOWN(a_control_known, align_i)

endmodule
