// Proof harness for the reset values of the trijet unit's jet valid bits and stage-1 valids.
module vy_trijet_reset_formal
  import vy_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input mass_settings_t   [1:0] mass_settings_i,
    input trijet_settings_t [1:0] trijet_settings_i,
    input logic                   list_valid_i,
    input event_tag_t             list_tag_i,
    input jet_list_t              list_i
);

  localparam int unsigned SUM_STAGES = LAT_TRIJET - 1;
  localparam int unsigned CLOCKS_W = 2;

  logic        masses_valid;
  event_tag_t  masses_tag;
  masses_t     masses;
  logic        pairs_valid;
  pair_codes_t pairs;
  logic        trijets_valid;
  event_tag_t  trijets_tag;
  trijets_t    trijets;
  logic        max_valid;
  m2_code_t    max_code;

  // The pair codes come from the pair-mass engine, as in the top, so that a
  // reset cancels the pairs of a list taken before it. Lists arrive at any
  // clock, closer than the event spacing as well.
  vy_pair_mass u_mass (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .settings_i    (mass_settings_i),
      .list_valid_i  (list_valid_i),
      .list_tag_i    (list_tag_i),
      .list_i        (list_i),
      .masses_valid_o(masses_valid),
      .masses_tag_o  (masses_tag),
      .masses_o      (masses),
      .pairs_valid_o (pairs_valid),
      .pairs_o       (pairs)
  );

  vy_trijet u_trijet (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .settings_i     (trijet_settings_i),
      .list_valid_i   (list_valid_i),
      .list_tag_i     (list_tag_i),
      .list_i         (list_i),
      .pairs_valid_i  (pairs_valid),
      .pairs_i        (pairs),
      .trijets_valid_o(trijets_valid),
      .trijets_tag_o  (trijets_tag),
      .trijets_o      (trijets),
      .max_valid_o    (max_valid),
      .max_code_o     (max_code)
  );

  // RESET
  // The reset is asserted in the first clock and free after it, so resets in
  // traffic and in the middle of an event are covered as well.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // LOAD AND CLOCKS SINCE RESET
  logic                     loaded_q;
  logic [     CLOCKS_W-1:0] clocks_q;
  logic [N_TRIJET_JETS-1:0] list_valid_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
      clocks_q <= '0;
    end else begin
      if (list_valid_i) begin
        loaded_q <= 1'b1;
      end
      if (clocks_q != '1) begin
        clocks_q <= clocks_q + 1'b1;
      end
    end
  end

  // Valid bits of the last list taken, kept without a reset of their own
  always_ff @(posedge clk_i) begin
    if (rst_ni && list_valid_i) begin
      for (int j = 0; j < N_TRIJET_JETS; j++) begin
        list_valid_bits_q[j] <= list_i[j].valid;
      end
    end
  end

  // HISTORY FOR THE COVERS
  // An event is cut when a reset comes while its list is in the pair
  // pipeline, before its pairs.
  logic busy_q = 1'b0;
  logic cut_q = 1'b0;

  always_ff @(posedge clk_i) begin
    busy_q <= (rst_ni && list_valid_i) || (u_mass.stage_valid_q[LAT_PAIR_CODES-1:1] != '0);
    if (!rst_ni && busy_q) begin
      cut_q <= 1'b1;
    end
  end

  // JET VALID BITS
  // Every valid in the pair pipeline belongs to a list taken since the last
  // reset, and from that list on the jet valid bits are those of the last
  // list. The bits are read only with the pair valid, so their reset value
  // never reaches a triplet, a window count or the largest code.
  always_comb begin
    if (!first_q) begin
      for (int k = 1; k <= LAT_PAIR_CODES; k++) begin
        assert (!u_mass.stage_valid_q[k] || loaded_q);
      end
      assert (!pairs_valid || loaded_q);
      if (loaded_q) begin
        assert (u_trijet.jet_valid_q == list_valid_bits_q);
      end
    end
  end

  // STAGE-1 VALIDS
  // A sum code formed from a stage-1 valid at its reset value stands in the
  // sum output up to the second clock edge after the release. The codes and
  // window counts are loaded two clocks after the pair valid, never that
  // early, and each load takes a code whose stage-1 valid came from the sum
  // input of two clocks before.
  logic load;

  assign load = u_trijet.stage_valid_q[SUM_STAGES];

  always_comb begin
    if (!first_q) begin
      assert (!u_trijet.stage_valid_q[1] || (clocks_q != '0));
      assert (!load || (clocks_q >= CLOCKS_W'(SUM_STAGES)));
    end
  end

  for (genvar i = 0; i < N_TRIJET_JETS - 2; i++) begin : g_first
    for (genvar j = i + 1; j < N_TRIJET_JETS - 1; j++) begin : g_second
      for (genvar k = j + 1; k < N_TRIJET_JETS; k++) begin : g_third
        logic sum_valid_in_q1;
        logic sum_valid_in_q2;
        logic s1_valid_past_q;

        always_ff @(posedge clk_i) begin
          sum_valid_in_q1 <= u_trijet.g_first[i].g_second[j].g_third[k].u_sum.valid_i;
          sum_valid_in_q2 <= sum_valid_in_q1;
          s1_valid_past_q <= u_trijet.g_first[i].g_second[j].g_third[k].u_sum.s1_valid_q;
        end

        always_comb begin
          if (!first_q && load) begin
            assert (s1_valid_past_q == sum_valid_in_q2);
          end
        end
      end
    end
  end

  // COVERS
  // Pairs of six valid jets, pairs after a reset that cut an event, and a
  // load of the trijet outputs after such a reset with the first triplet
  // valid in stage 1.
  logic s1_first_triplet_past;

  assign s1_first_triplet_past = g_first[0].g_second[1].g_third[2].s1_valid_past_q;

  always_comb begin
    if (!first_q && rst_ni) begin
      cover (pairs_valid && (u_trijet.jet_valid_q == '1));
      cover (pairs_valid && cut_q && (u_trijet.jet_valid_q != '0));
      cover (load && cut_q && s1_first_triplet_past);
    end
  end

endmodule
