// Pair-mass engine: all 66 dijet mass codes, their maximum and window counts.
`include "vy_assert.svh"

module vy_pair_mass
  import vy_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which Verilator sees as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input mass_settings_t [1:0] settings_i,

    input logic       list_valid_i,
    input event_tag_t list_tag_i,
    input jet_list_t  list_i,

    output logic       masses_valid_o,
    output event_tag_t masses_tag_o,
    output masses_t    masses_o,

    output logic        pairs_valid_o,
    output pair_codes_t pairs_o
);

  localparam int unsigned PAIR_STAGES = 7;
  localparam int unsigned WINDOW_STAGES = 2;
  localparam int unsigned LOAD_DELAY = 1 + PAIR_STAGES + WINDOW_STAGES;
  localparam int unsigned CODES_TO_MASSES = LAT_PAIR - LAT_PAIR_CODES;

  // Pair number of jets (i, j) with i < j, in the order (0,1), (0,2) .. (10,11)
  function automatic int unsigned pair_index(input int unsigned i, input int unsigned j);
    return i * N_JETS - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  // LIST CAPTURE
  // Each jet takes its eta position from the row here, once for all the
  // pairs it is in.
  jet_list_t               list_q;
  event_tag_t              tag_q;
  eta_pos_t   [N_JETS-1:0] position_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q     <= '0;
      tag_q      <= '0;
      position_q <= '0;
    end else if (list_valid_i) begin
      list_q <= list_i;
      tag_q  <= list_tag_i;
      for (int j = 0; j < N_JETS; j++) begin
        position_q[j] <= ETA_POS[list_i[j].row];
      end
    end
  end

  // PAIRS
  logic     [N_PAIRS-1:0]             pair_valid;
  logic     [N_PAIRS-1:0][DETA_W-1:0] pair_deta;
  m2_code_t [N_PAIRS-1:0]             pair_code;
  logic     [N_PAIRS-1:0]             jets_valid;  // for the checks only

  for (genvar i = 0; i < N_JETS - 1; i++) begin : g_first
    for (genvar j = i + 1; j < N_JETS; j++) begin : g_second
      localparam int unsigned P = pair_index(i, j);

      vy_pair_mass_pair u_pair (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .jet_a_i     (list_q[i]),
          .jet_b_i     (list_q[j]),
          .position_a_i(position_q[i]),
          .position_b_i(position_q[j]),
          .valid_o     (pair_valid[P]),
          .deta_o      (pair_deta[P]),
          .code_o      (pair_code[P])
      );

      `VY_ASSERT(a_invalid_pair_empty,
                 masses_valid_o && !(list_q[i].valid && list_q[j].valid) |->
                 masses_o.code[P] == '0 && masses_o.deta[P] == '0)
      assign jets_valid[P] = list_q[i].valid && list_q[j].valid;
    end
  end

  // WINDOWS AND MAXIMUM
  logic     [N_WINDOWS-1:0][WIN_COUNT_W-1:0] win_count;
  m2_code_t                                  max_code;

  vy_pair_mass_windows u_windows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .window_i   (settings_i[tag_q.bank].window),
      .valid_i    (pair_valid),
      .deta_i     (pair_deta),
      .code_i     (pair_code),
      .win_count_o(win_count),
      .max_code_o (max_code)
  );

  // OUTPUT
  // The pair codes are sampled three clocks after they settle, and each pair
  // gives its dEta straight from its first stage. The captured list does not
  // change before the next event, 81 clocks on, so both still belong to this
  // event and need no delay registers of their own.
  // Only the load and output stages are read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [LAT_PAIR:1] stage_valid_q;
  /* verilator lint_on UNUSEDSIGNAL */
  event_tag_t              masses_tag_q;
  masses_t                 masses_q;

  vy_delay #(
      .WIDTH(1),
      .DEPTH(LAT_PAIR)
  ) u_valid_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(list_valid_i),
      .taps_o(stage_valid_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      masses_tag_q <= '0;
    end else if (stage_valid_q[LOAD_DELAY]) begin
      masses_tag_q <= tag_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[LOAD_DELAY]) begin
      masses_q.deta      <= pair_deta;
      masses_q.code      <= pair_code;
      masses_q.max_code  <= max_code;
      masses_q.win_count <= win_count;
    end
  end

  assign masses_valid_o = stage_valid_q[LAT_PAIR];
  assign masses_tag_o   = masses_tag_q;
  assign masses_o       = masses_q;

  // PAIR RESULTS
  // Pair registers as they stand, for the trijet unit
  assign pairs_valid_o  = stage_valid_q[LAT_PAIR_CODES];
  assign pairs_o.valid  = pair_valid;
  assign pairs_o.deta   = pair_deta;
  assign pairs_o.code   = pair_code;

  // ASSERTIONS
  `VY_ASSERT_INIT(a_load_before_valid, LOAD_DELAY == LAT_PAIR - 1)
  `VY_ASSERT_INIT(a_pairs_at_codes, 1 + PAIR_STAGES == LAT_PAIR_CODES)
  `VY_ASSERT(a_list_spacing, list_valid_i |=> !list_valid_i [* LAT_PAIR - 1])
  `VY_ASSERT(a_list_held, stage_valid_q[LOAD_DELAY] |-> list_q == $past(list_q, LOAD_DELAY - 1))
  `VY_ASSERT(a_masses_latency, list_valid_i |-> ##LAT_PAIR masses_valid_o)
  // Both checks look back the whole pipeline depth on purpose.
  /* verilator lint_off TICKCOUNT */
  `VY_ASSERT(a_masses_from_list, masses_valid_o |-> $past(list_valid_i, LAT_PAIR))
  `VY_ASSERT(a_masses_tag, masses_valid_o |-> masses_tag_o == $past(list_tag_i, LAT_PAIR))
  /* verilator lint_on TICKCOUNT */
  `VY_ASSERT_KNOWN(a_masses_known, masses_valid_o ? masses_o : '0)
  `VY_ASSERT(a_pairs_latency, list_valid_i |-> ##LAT_PAIR_CODES pairs_valid_o)
  `VY_ASSERT_KNOWN(a_pairs_known, pairs_valid_o ? pairs_o : '0)
  // The masses of an event are the pair results three clocks on.
  `VY_ASSERT(a_pairs_code_as_masses, masses_valid_o |-> masses_o.code == $past(pairs_o.code,
                                                                               CODES_TO_MASSES))
  `VY_ASSERT(a_pairs_deta_as_masses, masses_valid_o |-> masses_o.deta == $past(pairs_o.deta,
                                                                               CODES_TO_MASSES))
  `VY_ASSERT(a_pairs_held, pairs_valid_o |=> $stable(pairs_o) [* CODES_TO_MASSES])
  `VY_ASSERT(a_pairs_valid_of_jets, pairs_valid_o |-> pairs_o.valid == jets_valid)

  for (genvar w = 0; w < N_WINDOWS; w++) begin : g_window_check
    `VY_ASSERT(a_count_bounded, masses_valid_o |-> masses_o.win_count[w] <= WIN_COUNT_W'(N_PAIRS))
  end

  for (genvar j = 0; j < N_JETS; j++) begin : g_position_check
    `VY_ASSERT(a_position_of_row,
               (stage_valid_q != '0) |-> position_q[j] == eta_position(32'(list_q[j].row)))
    `VY_ASSERT(a_valid_position_of_row,
               list_q[j].valid |-> position_q[j] == eta_position(32'(list_q[j].row)))
  end

  for (genvar p = 0; p < N_PAIRS; p++) begin : g_pair_check
    `VY_ASSERT(a_max_covers_pair, masses_valid_o |-> masses_o.max_code >= masses_o.code[p])
  end

endmodule
