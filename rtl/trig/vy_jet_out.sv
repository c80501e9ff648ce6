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
    input logic        trijets_valid_i,
    input trijets_t    trijets_i,
    input logic        trijet_max_valid_i,
    input m2_code_t    trijet_max_i,
    input cond_event_t cond_event_i,
    input rho_t        rho_i,
    input decision_t   decision_i,

    // Candidate lists and found counts
    input logic                          eg_valid_i,
    input clus_list_t                    eg_list_i,
    input logic       [CLUS_FOUND_W-1:0] eg_found_i,
    input logic                          tau_valid_i,
    input clus_list_t                    tau_list_i,
    input logic       [CLUS_FOUND_W-1:0] tau_found_i,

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
  localparam int unsigned HALF_W = REC_W / 2;
  localparam int unsigned N_CLUS_WORDS = N_CLUS / 2;
  localparam logic [WORD_IDX_W-1:0] FIRST_FILL_WORD = WORD_IDX_W'(REC_EG_WORD0);
  localparam logic [WORD_IDX_W-1:0] LAST_FILL_WORD = WORD_IDX_W'(REC_EG_WORD0 - 1);

  // record words
  localparam int unsigned REC_HEADER_WORD = 0;
  localparam int unsigned REC_QUALITY_WORD = 1;
  localparam int unsigned REC_HT_WORD = 8;  // HT and MHT_X
  localparam int unsigned REC_MHT_Y_WORD = 9;
  localparam int unsigned REC_MHT2_WORD = 10;
  localparam int unsigned REC_MASS_WORD = 11;  // maximum code, passes, fired items
  localparam int unsigned REC_WINDOW_WORD = 12;
  localparam int unsigned REC_DECISION_WORD = 13;

  // field positions
  localparam int unsigned HDR_MARKER_LSB = 56;
  localparam int unsigned HDR_BCID_LSB = 44;
  localparam int unsigned HDR_EVENT_LSB = 28;
  localparam int unsigned HDR_DROP_BIT = 27;
  localparam int unsigned HDR_ACCEPT_BIT = 26;
  localparam int unsigned HDR_FORMAT_LSB = 20;
  localparam int unsigned HDR_EG_FOUND_LSB = 10;
  localparam int unsigned HDR_TAU_FOUND_LSB = 0;
  localparam int unsigned QUALITY_FLAGS_LSB = 48;
  localparam int unsigned MHT_X_LSB = 32;
  localparam int unsigned HT_PASS_LSB = 24;
  localparam int unsigned MHT_PASS_LSB = 28;
  localparam int unsigned FIRED_LSB = 32;
  localparam int unsigned DEC_ACCEPT_BIT = 32;
  localparam int unsigned DEC_VETO_LSB = 33;

  typedef logic [REC_WORDS-1:0][REC_W-1:0] record_t;

  // Sums as the record carries them, without the jet angles
  typedef struct packed {
    logic [HT_W-1:0] ht;
    logic signed [MHT_W-1:0] mht_x;
    logic signed [MHT_W-1:0] mht_y;
    logic [MHT2_W-1:0] mht2;
    logic [N_HT_THR-1:0] ht_pass;
    logic [N_MHT_THR-1:0] mht_pass;
    phi_t mht_phi;
  } record_sums_t;

  function automatic logic [31:0] jet_field(input jet_t jet);
    return {jet.valid, jet.sat, jet.row, 1'b0, jet.phi, jet.et};
  endfunction

  function automatic logic [31:0] clus_field(input clus_t cand);
    return {cand.valid, cand.sat, cand.row, cand.iso, cand.phi, 2'b00, cand.et};
  endfunction

  function automatic logic [31:0] pair_field(input logic [DETA_W-1:0] deta,
                                             input logic [M2_W-1:0] code);
    return 32'({deta, code});
  endfunction

  // CAPTURE
  event_tag_t list_tag_q;
  jet_list_t list_q;
  record_sums_t sums_q;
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
      sums_q.ht <= sums_i.ht;
      sums_q.mht_x <= sums_i.mht_x;
      sums_q.mht_y <= sums_i.mht_y;
      sums_q.mht2 <= sums_i.mht2;
      sums_q.ht_pass <= sums_i.ht_pass;
      sums_q.mht_pass <= sums_i.mht_pass;
      sums_q.mht_phi <= sums_i.mht_phi;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      masses_q <= '0;
    end else if (masses_valid_i) begin
      masses_q <= masses_i;
    end
  end

  // The record keeps the window counts and the largest code, not the codes
  // of the triplets.
  logic [N_TRIJET_WINDOWS-1:0][TRIJET_COUNT_W-1:0] trijet_count_q;
  m2_code_t trijet_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trijet_count_q <= '0;
    end else if (trijets_valid_i) begin
      trijet_count_q <= trijets_i.win_count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trijet_max_q <= '0;
    end else if (trijet_max_valid_i) begin
      trijet_max_q <= trijet_max_i;
    end
  end

  clus_list_t eg_list_q;
  clus_list_t tau_list_q;
  logic [CLUS_FOUND_W-1:0] eg_found_q;
  logic [CLUS_FOUND_W-1:0] tau_found_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eg_list_q  <= '0;
      eg_found_q <= '0;
    end else if (eg_valid_i) begin
      eg_list_q  <= eg_list_i;
      eg_found_q <= eg_found_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tau_list_q  <= '0;
      tau_found_q <= '0;
    end else if (tau_valid_i) begin
      tau_list_q  <= tau_list_i;
      tau_found_q <= tau_found_i;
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

  // RHO of the decided event
  rho_value_t rho_read;
  logic [RHO_GOOD_W-1:0] good_read;

  vy_jet_out_rho u_rho (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rho_i     (rho_i),
      .read_i    (decision_i.valid),
      .read_tag_i(decision_i.tag),
      .rho_o     (rho_read),
      .good_o    (good_read)
  );

  logic cond_match;
  logic write_q;
  event_tag_t tag_q;
  logic accept_q;
  logic [N_ITEMS-1:0] fired_q;
  logic [N_ITEMS-1:0] eligible_q;
  logic [N_VETO_CAUSES-1:0] veto_q;
  quality_t quality_q;
  rho_value_t rho_q;
  logic [RHO_GOOD_W-1:0] good_q;

  // The zero-suppressed count, the jet angles to the MHT and the triplet
  // codes are not part of the record.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ZS_COUNT_W-1:0] unused_zs_count;
  logic [N_JETS-1:0][DPHI_W-1:0] unused_dphi_mht;
  logic [N_TRIPLETS-1:0][M2_W-1:0] unused_trijet_codes;
  assign unused_zs_count = cond_event_i.zs_count;
  assign unused_dphi_mht = sums_i.dphi_mht;
  assign unused_trijet_codes = trijets_i.code;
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
      rho_q <= '0;
      good_q <= '0;
    end else begin
      write_q <= decision_i.valid;
      if (decision_i.valid) begin
        tag_q <= decision_i.tag;
        accept_q <= decision_i.accept;
        fired_q <= decision_i.fired;
        eligible_q <= decision_i.eligible;
        veto_q <= decision_i.veto;
        quality_q <= cond_match ? cond_quality_q : '0;
        rho_q <= rho_read;
        good_q <= good_read;
      end
    end
  end

  // RECORD WORDS
  logic drop_pending_q;
  record_t record;

  always_comb begin
    record = '0;

    record[REC_HEADER_WORD][HDR_MARKER_LSB+:8] = REC_MARKER;
    record[REC_HEADER_WORD][HDR_BCID_LSB+:BCID_W] = tag_q.bcid;
    record[REC_HEADER_WORD][HDR_EVENT_LSB+:EVNUM_W] = tag_q.event_num;
    record[REC_HEADER_WORD][HDR_DROP_BIT] = drop_pending_q;
    record[REC_HEADER_WORD][HDR_ACCEPT_BIT] = accept_q;
    record[REC_HEADER_WORD][HDR_FORMAT_LSB+:REC_FORMAT_W] = REC_FORMAT;
    record[REC_HEADER_WORD][HDR_EG_FOUND_LSB+:CLUS_FOUND_W] = eg_found_q;
    record[REC_HEADER_WORD][HDR_TAU_FOUND_LSB+:CLUS_FOUND_W] = tau_found_q;

    record[REC_QUALITY_WORD][QUALITY_FLAGS_LSB+:QFLAG_W] = quality_q.flags;
    record[REC_QUALITY_WORD][N_LANES-1:0] = quality_q.lanes;

    for (int j = 0; j < N_JETS; j++) begin
      record[REC_JET_WORD0+(j>>1)][HALF_W*(j&1)+:HALF_W] = jet_field(list_q[j]);
    end

    record[REC_HT_WORD][HT_W-1:0] = sums_q.ht;
    record[REC_HT_WORD][MHT_X_LSB+:MHT_W] = sums_q.mht_x;
    record[REC_MHT_Y_WORD][MHT_W-1:0] = sums_q.mht_y;
    record[REC_RHO_WORD][REC_RHO_LSB+:RHO_W] = rho_q;
    record[REC_RHO_WORD][REC_RHO_GOOD_LSB+:RHO_GOOD_W] = good_q;
    record[REC_MHT2_WORD][MHT2_W-1:0] = sums_q.mht2;

    record[REC_MASS_WORD][M2_W-1:0] = masses_q.max_code;
    record[REC_MASS_WORD][HT_PASS_LSB+:N_HT_THR] = sums_q.ht_pass;
    record[REC_MASS_WORD][MHT_PASS_LSB+:N_MHT_THR] = sums_q.mht_pass;
    record[REC_MASS_WORD][FIRED_LSB+:N_ITEMS] = fired_q;

    for (int n = 0; n < N_WINDOWS; n++) begin
      record[REC_WINDOW_WORD][WIN_COUNT_W*n+:WIN_COUNT_W] = masses_q.win_count[n];
    end

    record[REC_DECISION_WORD][N_ITEMS-1:0] = eligible_q;
    record[REC_DECISION_WORD][DEC_ACCEPT_BIT] = accept_q;
    record[REC_DECISION_WORD][DEC_VETO_LSB+:N_VETO_CAUSES] = veto_q;

    for (int w = 0; w < N_PAIR_WORDS; w++) begin
      record[REC_PAIR_WORD0+w][HALF_W-1:0] = pair_field(masses_q.deta[2*w], masses_q.code[2*w]);
      record[REC_PAIR_WORD0+w][REC_W-1:HALF_W] =
          pair_field(masses_q.deta[2*w+1], masses_q.code[2*w+1]);
    end

    record[REC_TOPO_WORD][M2_W-1:0] = trijet_max_q;
    for (int t = 0; t < N_TRIJET_WINDOWS; t++) begin
      record[REC_TOPO_WORD][REC_TRIJET_COUNT_LSB+REC_TRIJET_COUNT_STRIDE*t+:TRIJET_COUNT_W] =
          trijet_count_q[t];
    end
    record[REC_TOPO_WORD][REC_MHT_PHI_LSB+:PHI_W] = sums_q.mht_phi;

    for (int w = 0; w < N_CLUS_WORDS; w++) begin
      record[REC_EG_WORD0+w][HALF_W-1:0] = clus_field(eg_list_q[2*w]);
      record[REC_EG_WORD0+w][REC_W-1:HALF_W] = clus_field(eg_list_q[2*w+1]);
      record[REC_TAU_WORD0+w][HALF_W-1:0] = clus_field(tau_list_q[2*w]);
      record[REC_TAU_WORD0+w][REC_W-1:HALF_W] = clus_field(tau_list_q[2*w+1]);
    end
  end

  // SLOT ALLOCATION
  // A slot is taken in the clock after the decision and stays full until the
  // handshake of its last word. Its record is written one word per clock from
  // the capture registers, which hold until the results of the next event
  // arrive, and the slot is read only once every word is in.
  logic [N_SLOTS_OUT-1:0] full_q;
  logic [N_SLOTS_OUT-1:0] written_q;
  logic write_slot_q;
  logic accept_record;
  logic drop_record;
  logic last_handshake;
  logic head_slot;

  assign accept_record = write_q && !full_q[write_slot_q];
  assign drop_record   = write_q && full_q[write_slot_q];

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

  // SLOT FILL
  // Word 0 is written in the allocation clock, then the words from the first
  // candidate word to the last word, then the rest from word 1. The candidate
  // lists of the next event can come while the last words of a record are
  // written, so their words go first.
  logic filling_q;
  logic fill_slot_q;
  logic [WORD_IDX_W-1:0] fill_word_q;
  logic fill_done;
  logic [WORD_IDX_W-1:0] write_word;
  logic write_slot;
  logic [2**WORD_IDX_W-1:0][REC_W-1:0] record_view;

  assign fill_done  = filling_q && (fill_word_q == LAST_FILL_WORD);
  assign write_word = accept_record ? '0 : fill_word_q;
  assign write_slot = accept_record ? write_slot_q : fill_slot_q;

  // Padded to a power of two so the word index never runs past the array.
  always_comb begin
    record_view = '0;
    record_view[REC_WORDS-1:0] = record;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filling_q   <= 1'b0;
      fill_slot_q <= 1'b0;
      fill_word_q <= '0;
    end else if (accept_record) begin
      filling_q   <= 1'b1;
      fill_slot_q <= write_slot_q;
      fill_word_q <= FIRST_FILL_WORD;
    end else if (fill_done) begin
      filling_q   <= 1'b0;
      fill_word_q <= '0;
    end else if (filling_q) begin
      fill_word_q <= (fill_word_q == LAST_WORD) ? WORD_IDX_W'(1) : fill_word_q + 1'b1;
    end
  end

  // READ ISSUE
  // Reads are issued while the two-word output queue, counting the word on
  // its way out of the RAM, has room for one more after this clock.
  localparam int unsigned QUEUE_DEPTH = 2;

  logic read_slot_q;
  logic [WORD_IDX_W-1:0] read_word_q;
  logic [1:0] queue_count_q;
  logic read_pending_q;
  logic read_pending_slot_q;
  logic read_pending_last_q;
  logic pop;
  logic read_issue;

  assign pop = m_tvalid_o && m_tready_i;
  assign read_issue = full_q[read_slot_q] && written_q[read_slot_q] &&
      (2'(queue_count_q) + 2'(read_pending_q) <= 2'(QUEUE_DEPTH - 1) + 2'(pop));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q <= 1'b0;
      read_word_q <= '0;
      read_pending_q <= 1'b0;
      read_pending_slot_q <= 1'b0;
      read_pending_last_q <= 1'b0;
    end else begin
      read_pending_q <= read_issue;
      if (read_issue) begin
        read_pending_slot_q <= read_slot_q;
        read_pending_last_q <= (read_word_q == LAST_WORD);
        if (read_word_q == LAST_WORD) begin
          read_word_q <= '0;
          read_slot_q <= !read_slot_q;
        end else begin
          read_word_q <= read_word_q + 1'b1;
        end
      end
    end
  end

  // RECORD SLOTS
  logic [N_SLOTS_OUT-1:0][REC_W-1:0] slot_rdata;

  for (genvar s = 0; s < N_SLOTS_OUT; s++) begin : g_slot
    logic write_en;
    logic read_en;

    assign write_en = (accept_record || filling_q) && (write_slot == 1'(s));
    assign read_en  = read_issue && (read_slot_q == 1'(s));

    vy_ram_1p #(
        .DEPTH(REC_WORDS),
        .WIDTH(REC_W)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (write_en || read_en),
        .we_i   (write_en),
        .addr_i (write_en ? write_word : read_word_q),
        .wdata_i(record_view[write_word]),
        .rdata_o(slot_rdata[s])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        full_q[s] <= 1'b0;
        written_q[s] <= 1'b0;
      end else begin
        if (accept_record && write_slot_q == 1'(s)) begin
          full_q[s] <= 1'b1;
          written_q[s] <= 1'b0;
        end else if (last_handshake && head_slot == 1'(s)) begin
          full_q[s] <= 1'b0;
        end
        if (fill_done && fill_slot_q == 1'(s)) begin
          written_q[s] <= 1'b1;
        end
      end
    end

    `VY_ASSERT(a_one_port, !(write_en && read_en))
  end

  // OUTPUT QUEUE
  // Entry 0 drives the stream. A word leaving the RAM goes to the first free
  // entry after this clock's pop.
  logic [QUEUE_DEPTH-1:0][REC_W-1:0] queue_data_q;
  logic [QUEUE_DEPTH-1:0] queue_last_q;
  logic [QUEUE_DEPTH-1:0] queue_slot_q;
  logic [0:0] push_index;

  assign push_index = 1'(queue_count_q - 2'(pop));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
      queue_data_q  <= '0;
      queue_last_q  <= '0;
      queue_slot_q  <= '0;
    end else begin
      if (pop) begin
        queue_data_q[0] <= queue_data_q[1];
        queue_last_q[0] <= queue_last_q[1];
        queue_slot_q[0] <= queue_slot_q[1];
      end
      if (read_pending_q) begin
        queue_data_q[push_index] <= slot_rdata[read_pending_slot_q];
        queue_last_q[push_index] <= read_pending_last_q;
        queue_slot_q[push_index] <= read_pending_slot_q;
      end
      queue_count_q <= queue_count_q + 2'(read_pending_q) - 2'(pop);
    end
  end

  assign m_tvalid_o = (queue_count_q != '0);
  assign m_tdata_o = queue_data_q[0];
  assign m_tlast_o = queue_last_q[0];
  assign head_slot = queue_slot_q[0];
  assign last_handshake = pop && m_tlast_o;

  // ASSERTIONS
  `VY_ASSERT_HANDSHAKE(a_stream_held, m_tvalid_o, m_tready_i, {m_tdata_o, m_tlast_o})
  `VY_ASSERT(a_cond_tag, decision_i.valid |-> cond_match)
  `VY_ASSERT(a_list_tag, write_q |-> list_tag_q == tag_q)
  `VY_ASSERT(a_no_overwrite, accept_record |-> !full_q[write_slot_q])
  `VY_ASSERT(a_fill_before_next, filling_q |-> !write_q)
  `VY_ASSERT(a_queue_bound, queue_count_q <= 2'(QUEUE_DEPTH))
  `VY_ASSERT(a_push_fits, read_pending_q |-> queue_count_q - 2'(pop) < 2'(QUEUE_DEPTH))
  `VY_ASSERT(a_read_written, read_issue |-> written_q[read_slot_q])
  `VY_ASSERT(a_drop_one_clock, dropped_o |=> !dropped_o)
  `VY_ASSERT_KNOWN(a_stream_known, {m_tvalid_o, m_tlast_o})
  `VY_COVER(c_drop, drop_record)
  `VY_COVER(c_both_full, &full_q)
  `VY_COVER(c_write_at_last_handshake, write_q && last_handshake)
  `VY_COVER(c_queue_full, queue_count_q == 2'(QUEUE_DEPTH))

`ifdef VY_ASSERTIONS_ON
  logic results_arrive;

  assign results_arrive = list_valid_i || sums_valid_i || masses_valid_i || trijets_valid_i ||
      trijet_max_valid_i || decision_i.valid;

  `VY_ASSERT(a_capture_held_while_fill, filling_q |-> !results_arrive)

  // From the decision to the write of the last candidate word
  logic candidates_in_use;

  assign candidates_in_use = decision_i.valid || write_q ||
      (filling_q && (fill_word_q >= FIRST_FILL_WORD));

  `VY_ASSERT(a_candidates_held_while_fill, candidates_in_use |-> !(eg_valid_i || tau_valid_i))

  // The largest trijet code of an event comes after its counts and no later
  // than its decision. Its word is written after the allocation clock.
  logic trijet_max_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trijet_max_due_q <= 1'b0;
    end else if (trijets_valid_i) begin
      trijet_max_due_q <= 1'b1;
    end else if (trijet_max_valid_i) begin
      trijet_max_due_q <= 1'b0;
    end
  end

  `VY_ASSERT(a_trijet_max_by_decision, decision_i.valid |-> !trijet_max_due_q || trijet_max_valid_i)
`endif

endmodule
