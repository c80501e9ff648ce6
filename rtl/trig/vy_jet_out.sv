// Event record assembly, two-record output buffer and AXI4-Stream master.
`include "vy_assert.svh"

module vy_jet_out
  import vy_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition, no logic does.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Event results
    input logic        list_valid_i,
    input event_tag_t  list_tag_i,
    input jet_list_t   list_i,
    input logic        sums_valid_i,
    input sums_t       sums_i,
    input logic        masses_valid_i,
    input masses_t     masses_i,
    input cond_event_t cond_event_i,
    input decision_t   decision_i,

    // Record stream
    output logic             m_tvalid_o,
    input  logic             m_tready_i,
    output logic [REC_W-1:0] m_tdata_o,
    output logic             m_tlast_o,
    output logic             dropped_o
);

  localparam int unsigned N_SLOTS_OUT = 2;
  localparam int unsigned WORD_IDX_W = $clog2(REC_WORDS);
  localparam int unsigned N_PAIR_WORDS = N_PAIRS / 2;
  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(REC_WORDS - 1);

  typedef logic [REC_WORDS-1:0][REC_W-1:0] record_t;

  function automatic logic [31:0] jet_field(input jet_t jet);
    return {jet.valid, jet.sat, jet.row, 1'b0, jet.phi, jet.et};
  endfunction

  function automatic logic [31:0] pair_field(input logic [DETA_W-1:0] deta,
                                             input logic [M2_W-1:0] code);
    return {2'b00, deta, code};
  endfunction

  // CAPTURE
  event_tag_t list_tag_q;
  jet_list_t list_q;
  sums_t sums_q;
  masses_t masses_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_tag_q <= '0;
      list_q <= '0;
    end else if (list_valid_i) begin
      list_tag_q <= list_tag_i;
      list_q <= list_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_q <= '0;
    end else if (sums_valid_i) begin
      sums_q <= sums_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      masses_q <= '0;
    end else if (masses_valid_i) begin
      masses_q <= masses_i;
    end
  end

  // The conditioner result is taken at its valid pulse, which comes between
  // the release and the decision of the same event. A result of another
  // event is replaced by zero.
  logic cond_seen_q;
  event_tag_t cond_tag_q;
  quality_t cond_quality_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cond_seen_q <= 1'b0;
      cond_tag_q <= '0;
      cond_quality_q <= '0;
    end else if (cond_event_i.valid) begin
      cond_seen_q <= 1'b1;
      cond_tag_q <= cond_event_i.tag;
      cond_quality_q <= cond_event_i.quality;
    end
  end

  logic cond_match;
  logic write_q;
  event_tag_t tag_q;
  logic accept_q;
  logic [N_ITEMS-1:0] fired_q;
  logic [N_ITEMS-1:0] eligible_q;
  logic [N_VETO_CAUSES-1:0] veto_q;
  quality_t quality_q;

  // The zero-suppressed count is not part of the record.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ZS_COUNT_W-1:0] unused_zs_count;
  assign unused_zs_count = cond_event_i.zs_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cond_match = cond_seen_q && (cond_tag_q == decision_i.tag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      tag_q <= '0;
      accept_q <= 1'b0;
      fired_q <= '0;
      eligible_q <= '0;
      veto_q <= '0;
      quality_q <= '0;
    end else begin
      write_q <= decision_i.valid;
      if (decision_i.valid) begin
        tag_q <= decision_i.tag;
        accept_q <= decision_i.accept;
        fired_q <= decision_i.fired;
        eligible_q <= decision_i.eligible;
        veto_q <= decision_i.veto;
        quality_q <= cond_match ? cond_quality_q : '0;
      end
    end
  end

  // RECORD WORDS
  logic drop_pending_q;
  record_t record;

  always_comb begin
    record = '0;

    record[0][63:56] = REC_MARKER;
    record[0][55:44] = tag_q.bcid;
    record[0][43:28] = tag_q.event_num;
    record[0][27] = drop_pending_q;
    record[0][26] = accept_q;

    record[1][63:48] = quality_q.flags;
    record[1][N_LANES-1:0] = quality_q.lanes;

    for (int j = 0; j < N_JETS; j++) begin
      record[REC_JET_WORD0+(j>>1)][32*(j&1)+:32] = jet_field(list_q[j]);
    end

    record[8][HT_W-1:0] = sums_q.ht;
    record[8][32+:MHT_W] = sums_q.mht_x;
    record[9][MHT_W-1:0] = sums_q.mht_y;
    record[10][MHT2_W-1:0] = sums_q.mht2;

    record[11][M2_W-1:0] = masses_q.max_code;
    record[11][27:24] = sums_q.ht_pass;
    record[11][31:28] = sums_q.mht_pass;
    record[11][63:32] = fired_q;

    for (int n = 0; n < N_WINDOWS; n++) begin
      record[12][WIN_COUNT_W*n+:WIN_COUNT_W] = masses_q.win_count[n];
    end

    record[13][N_ITEMS-1:0] = eligible_q;
    record[13][32] = accept_q;
    record[13][33+:N_VETO_CAUSES] = veto_q;

    for (int w = 0; w < N_PAIR_WORDS; w++) begin
      record[REC_PAIR_WORD0+w][31:0]  = pair_field(masses_q.deta[2*w], masses_q.code[2*w]);
      record[REC_PAIR_WORD0+w][63:32] = pair_field(masses_q.deta[2*w+1], masses_q.code[2*w+1]);
    end
  end

  // BUFFER
  logic [N_SLOTS_OUT-1:0] full_q;
  logic write_slot_q;
  logic read_slot_q;
  logic [WORD_IDX_W-1:0] read_word_q;
  record_t [N_SLOTS_OUT-1:0] buffer_q;
  logic accept_record;
  logic drop_record;
  logic last_handshake;
  logic out_slot_q;

  assign accept_record = write_q && !full_q[write_slot_q];
  assign drop_record = write_q && full_q[write_slot_q];
  assign last_handshake = m_tvalid_o && m_tready_i && m_tlast_o;

  // Storage has no reset: a slot is read only after a record was written into it.
  for (genvar s = 0; s < N_SLOTS_OUT; s++) begin : g_slot
    always_ff @(posedge clk_i) begin
      if (accept_record && write_slot_q == 1'(s)) begin
        buffer_q[s] <= record;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        full_q[s] <= 1'b0;
      end else if (accept_record && write_slot_q == 1'(s)) begin
        full_q[s] <= 1'b1;
      end else if (last_handshake && out_slot_q == 1'(s)) begin
        full_q[s] <= 1'b0;
      end
    end
  end

  logic dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= 1'b0;
      drop_pending_q <= 1'b0;
      dropped_q <= 1'b0;
    end else begin
      dropped_q <= drop_record;
      if (accept_record) begin
        write_slot_q   <= !write_slot_q;
        drop_pending_q <= 1'b0;
      end else if (drop_record) begin
        drop_pending_q <= 1'b1;
      end
    end
  end

  assign dropped_o = dropped_q;

  // OUTPUT REGISTER
  // A slot stays full until the handshake of its last word, so the word held
  // here still counts against the buffer. The read side moves to the other
  // slot as soon as the last word is loaded.
  logic word_ready;
  logic load;
  logic out_valid_q;
  logic out_last_q;
  logic [REC_W-1:0] out_data_q;

  assign word_ready = full_q[read_slot_q];
  assign load = word_ready && (!out_valid_q || m_tready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q <= 1'b0;
      read_word_q <= '0;
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_slot_q  <= 1'b0;
    end else begin
      if (load) begin
        out_valid_q <= 1'b1;
        out_last_q  <= (read_word_q == LAST_WORD);
        out_slot_q  <= read_slot_q;
        if (read_word_q == LAST_WORD) begin
          read_word_q <= '0;
          read_slot_q <= !read_slot_q;
        end else begin
          read_word_q <= read_word_q + 1'b1;
        end
      end else if (m_tready_i) begin
        out_valid_q <= 1'b0;
        out_last_q  <= 1'b0;
      end
    end
  end

  // The read slot is padded to a power of two so the word index never runs
  // past the array.
  logic [2**WORD_IDX_W-1:0][REC_W-1:0] read_view;

  always_comb begin
    read_view = '0;
    read_view[REC_WORDS-1:0] = buffer_q[read_slot_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_data_q <= '0;
    end else if (load) begin
      out_data_q <= read_view[read_word_q];
    end
  end

  assign m_tvalid_o = out_valid_q;
  assign m_tdata_o  = out_data_q;
  assign m_tlast_o  = out_last_q;

  // ASSERTIONS
  `VY_ASSERT_HANDSHAKE(a_stream_held, m_tvalid_o, m_tready_i, {m_tdata_o, m_tlast_o})
  `VY_ASSERT(a_cond_tag, decision_i.valid |-> cond_match)
  `VY_ASSERT(a_list_tag, write_q |-> list_tag_q == tag_q)
  `VY_ASSERT(a_no_overwrite, accept_record |-> !full_q[write_slot_q])
  `VY_ASSERT(a_load_from_full, load |-> full_q[read_slot_q])
  `VY_ASSERT(a_last_word, load |-> (read_word_q <= LAST_WORD))
  `VY_ASSERT(a_drop_one_clock, dropped_o |=> !dropped_o)
  `VY_ASSERT_KNOWN(a_stream_known, {m_tvalid_o, m_tlast_o})
  `VY_COVER(c_drop, drop_record)
  `VY_COVER(c_both_full, &full_q)
  `VY_COVER(c_write_at_last_handshake, write_q && last_handshake)

endmodule
