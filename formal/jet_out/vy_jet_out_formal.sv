// Proof harness for the record word index and tag of the event record writer.
module vy_jet_out_formal
  import vy_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          list_valid_i,
    input event_tag_t                    list_tag_i,
    input jet_list_t                     list_i,
    input logic                          sums_valid_i,
    input sums_t                         sums_i,
    input logic                          masses_valid_i,
    input masses_t                       masses_i,
    input logic                          trijets_valid_i,
    input trijets_t                      trijets_i,
    input logic                          trijet_max_valid_i,
    input m2_code_t                      trijet_max_i,
    input cond_event_t                   cond_event_i,
    input decision_t                     decision_i,
    input logic                          eg_valid_i,
    input clus_list_t                    eg_list_i,
    input logic       [CLUS_FOUND_W-1:0] eg_found_i,
    input logic                          tau_valid_i,
    input clus_list_t                    tau_list_i,
    input logic       [CLUS_FOUND_W-1:0] tau_found_i,
    input logic                          m_tready_i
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

  // COVERS
  // A record is taken with the format number in its header word, its fill
  // wraps from the last word to word 1, and a record taken after the tag load
  // carries a nonzero event number in its header.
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
    end
  end

endmodule
