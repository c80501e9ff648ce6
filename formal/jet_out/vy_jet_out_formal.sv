// Proof harness for the record word index, tag and RHO of the event record writer.
module vy_jet_out_formal
  import vy_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           list_valid_i,
    input event_tag_t                     list_tag_i,
    input jet_list_t                      list_i,
    input logic                           sums_valid_i,
    input sums_t                          sums_i,
    input logic                           masses_valid_i,
    input masses_t                        masses_i,
    input logic                           trijets_valid_i,
    input trijets_t                       trijets_i,
    input logic                           trijet_max_valid_i,
    input m2_code_t                       trijet_max_i,
    input cond_event_t                    cond_event_i,
    input rho_t                           rho_i,
    input decision_t                      decision_i,
    input logic                           eg_valid_i,
    input clus_list_t                     eg_list_i,
    input logic        [CLUS_FOUND_W-1:0] eg_found_i,
    input logic                           tau_valid_i,
    input clus_list_t                     tau_list_i,
    input logic        [CLUS_FOUND_W-1:0] tau_found_i,
    input logic                           m_tready_i
);

  localparam int unsigned N_SLOTS = 2;

  logic             tvalid;
  logic [REC_W-1:0] tdata;
  logic             tlast;
  logic             dropped;

  vy_jet_out u_out (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .list_valid_i      (list_valid_i),
      .list_tag_i        (list_tag_i),
      .list_i            (list_i),
      .sums_valid_i      (sums_valid_i),
      .sums_i            (sums_i),
      .masses_valid_i    (masses_valid_i),
      .masses_i          (masses_i),
      .trijets_valid_i   (trijets_valid_i),
      .trijets_i         (trijets_i),
      .trijet_max_valid_i(trijet_max_valid_i),
      .trijet_max_i      (trijet_max_i),
      .cond_event_i      (cond_event_i),
      .rho_i             (rho_i),
      .decision_i        (decision_i),
      .eg_valid_i        (eg_valid_i),
      .eg_list_i         (eg_list_i),
      .eg_found_i        (eg_found_i),
      .tau_valid_i       (tau_valid_i),
      .tau_list_i        (tau_list_i),
      .tau_found_i       (tau_found_i),
      .m_tvalid_o        (tvalid),
      .m_tready_i        (m_tready_i),
      .m_tdata_o         (tdata),
      .m_tlast_o         (tlast),
      .dropped_o         (dropped)
  );

  // RESET AT THE START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // TAG LOAD SINCE RESET
  logic tag_loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_loaded_q <= 1'b0;
    end else if (decision_i.valid) begin
      tag_loaded_q <= 1'b1;
    end
  end

  // RHO PULSES
  // The newest and the one before, kept apart from the store of the design.
  // Event numbers of successive pulses alternate in parity, as the aligner
  // counts events one by one, and every decision names one of the two.
  rho_t newest_q;
  rho_t older_q;
  rho_value_t expected_rho_q;
  logic [RHO_GOOD_W-1:0] expected_good_q;

  function automatic logic same_event(input rho_t pulse, input event_tag_t tag);
    return pulse.valid && pulse.tag.bcid == tag.bcid && pulse.tag.event_num == tag.event_num;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_q <= '0;
      older_q  <= '0;
    end else if (rho_i.valid) begin
      newest_q <= rho_i;
      older_q  <= newest_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_rho_q  <= '0;
      expected_good_q <= '0;
    end else if (decision_i.valid) begin
      if (same_event(newest_q, decision_i.tag)) begin
        expected_rho_q  <= newest_q.rho;
        expected_good_q <= newest_q.good;
      end else begin
        expected_rho_q  <= older_q.rho;
        expected_good_q <= older_q.good;
      end
    end
  end

  always_comb begin
    if (!first_q) begin
      if (rho_i.valid && newest_q.valid) begin
        assume (rho_i.tag.event_num[0] != newest_q.tag.event_num[0]);
      end
      if (decision_i.valid) begin
        assume (same_event(newest_q, decision_i.tag) || same_event(older_q, decision_i.tag));
      end
    end
  end

  // PROPERTIES
  // The fill index stays inside the record, so every RAM write selects a
  // record word and never one of the padding words of the write view.
  always_comb begin
    if (!first_q) begin
      assert (32'(u_out.fill_word_q) < REC_WORDS);
      if (u_out.accept_record || u_out.filling_q) begin
        assert (32'(u_out.write_word) < REC_WORDS);
      end
    end
  end

  // Tag loaded before any record write
  always_comb begin
    if (!first_q) begin
      if (u_out.write_q || u_out.filling_q) begin
        assert (tag_loaded_q);
      end
    end
  end

  for (genvar s = 0; s < N_SLOTS; s++) begin : g_slot
    always_comb begin
      if (!first_q && u_out.g_slot[s].write_en) begin
        assert (tag_loaded_q);
      end
    end
  end

  // The store holds both pulses under their parity, a decision reads a
  // written entry of its own event, and word 9 carries the RHO and G of the
  // decided event.
  localparam int unsigned RHO_WORD = 9;
  localparam int unsigned RHO_LSB = 32;
  localparam int unsigned GOOD_LSB = 48;

  logic [REC_W-1:0] rho_word;

  assign rho_word = u_out.record_view[RHO_WORD];

  always_comb begin
    if (!first_q) begin
      if (newest_q.valid) begin
        assert (u_out.u_rho.entry_q[newest_q.tag.event_num[0]] == newest_q);
      end
      if (older_q.valid) begin
        assert (u_out.u_rho.entry_q[older_q.tag.event_num[0]] == older_q);
      end
      if (decision_i.valid) begin
        assert (u_out.u_rho.entry.valid);
        assert (u_out.u_rho.entry.tag.bcid == decision_i.tag.bcid);
        assert (u_out.u_rho.entry.tag.event_num == decision_i.tag.event_num);
      end
      assert (rho_word[RHO_LSB+:RHO_W] == expected_rho_q);
      assert (rho_word[GOOD_LSB+:RHO_GOOD_W] == expected_good_q);
    end
  end

  // COVERS
  // A record is taken with the format number in its header word, its fill
  // wraps from the last word to word 1, and a record taken after the tag load
  // carries a nonzero event number in its header. Word 9 is written with a
  // nonzero RHO, and a record takes a nonzero RHO and G while the store
  // already holds the next event.
  localparam int unsigned LAST_WORD = REC_WORDS - 1;
  localparam int unsigned HDR_FORMAT_LSB = 20;
  localparam int unsigned HDR_EVENT_LSB = 28;

  always_comb begin
    if (!first_q) begin
      cover (u_out.accept_record &&
             u_out.record_view[0][HDR_FORMAT_LSB+:REC_FORMAT_W] == REC_FORMAT);
      cover (u_out.filling_q && 32'(u_out.fill_word_q) == LAST_WORD);
      cover (u_out.accept_record && tag_loaded_q &&
             u_out.record_view[0][HDR_EVENT_LSB+:EVNUM_W] != '0);
      cover ((u_out.accept_record || u_out.filling_q) && 32'(u_out.write_word) == RHO_WORD &&
             rho_word[RHO_LSB+:RHO_W] != '0);
      cover (u_out.accept_record && rho_word[RHO_LSB+:RHO_W] != '0 &&
             rho_word[GOOD_LSB+:RHO_GOOD_W] != '0 &&
             newest_q.tag.event_num == u_out.tag_q.event_num + 1'b1);
    end
  end

endmodule
