// Trigger menu: shared conditions, 32 items, prescalers and the item mask.
`include "vy_assert.svh"

module vy_menu
  import vy_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which Verilator sees as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input menu_settings_t [1:0] settings_i,

    // Only the ET and row of the jets and candidates, the isolation flags, the
    // pass bits and jet dPhi of the sums, the pair and trijet window counts
    // and the quality flags are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       list_valid_i,
    input event_tag_t list_tag_i,
    input jet_list_t  list_i,

    input logic       sums_valid_i,
    input event_tag_t sums_tag_i,
    input sums_t      sums_i,

    input logic       masses_valid_i,
    input event_tag_t masses_tag_i,
    input masses_t    masses_i,

    input logic       trijets_valid_i,
    input event_tag_t trijets_tag_i,
    input trijets_t   trijets_i,

    input cond_event_t cond_event_i,

    input logic       eg_valid_i,
    input event_tag_t eg_tag_i,
    input clus_list_t eg_list_i,

    input logic       tau_valid_i,
    input event_tag_t tau_tag_i,
    input clus_list_t tau_list_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                     menu_valid_o,
    output event_tag_t               menu_tag_o,
    output logic       [N_ITEMS-1:0] menu_fired_o
);

  typedef logic [N_JET_CONDS-1:0][JET_COUNT_W-1:0] jet_counts_t;
  typedef logic [N_CLUS_CONDS-1:0][CLUS_COUNT_W-1:0] clus_counts_t;

  function automatic clus_counts_t clus_counts(input clus_list_t list,
                                               input clus_cond_cfg_t [N_CLUS_CONDS-1:0] cfg);
    clus_counts_t count;
    for (int c = 0; c < N_CLUS_CONDS; c++) begin
      count[c] = '0;
      for (int j = 0; j < N_CLUS; j++) begin
        if (list[j].valid && (list[j].et >= cfg[c].et) && (list[j].row >= cfg[c].eta_min) &&
            (list[j].row <= cfg[c].eta_max) && (list[j].iso || !cfg[c].iso)) begin
          count[c] = count[c] + CLUS_COUNT_W'(1);
        end
      end
    end
    return count;
  endfunction

  // JET CONDITIONS
  jet_cond_cfg_t [N_JET_CONDS-1:0] jet_cfg;
  jet_counts_t jet_count;
  jet_counts_t jet_count_q;
  event_tag_t list_tag_q;

  assign jet_cfg = settings_i[list_tag_i.bank].jet_cond;

  always_comb begin
    for (int c = 0; c < N_JET_CONDS; c++) begin
      jet_count[c] = '0;
      for (int j = 0; j < N_JETS; j++) begin
        if (list_i[j].valid && (list_i[j].et >= jet_cfg[c].et) &&
            (list_i[j].row >= jet_cfg[c].eta_min) && (list_i[j].row <= jet_cfg[c].eta_max)) begin
          jet_count[c] = jet_count[c] + JET_COUNT_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jet_count_q <= '0;
      list_tag_q  <= '0;
    end else if (list_valid_i) begin
      jet_count_q <= jet_count;
      list_tag_q  <= list_tag_i;
    end
  end

  // JET-MHT CONDITIONS
  // The list cuts are taken with the list, and the dPhi cut and the count
  // with the sums in stage 1.
  jet_mht_cond_cfg_t [N_JET_MHT_CONDS-1:0]                  jet_mht_cfg;
  logic              [N_JET_MHT_CONDS-1:0][JET_COUNT_W-1:0] jet_mht_count;
  logic              [N_JET_MHT_CONDS-1:0]                  jet_mht_pass;

  assign jet_mht_cfg = settings_i[list_tag_i.bank].jet_mht_cond;

  for (genvar c = 0; c < N_JET_MHT_CONDS; c++) begin : g_jet_mht
    vy_menu_jet_mht u_cond (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .cond_i      (jet_mht_cfg[c]),
        .list_valid_i(list_valid_i),
        .list_i      (list_i),
        .sums_valid_i(sums_valid_i),
        .sums_i      (sums_i),
        .count_o     (jet_mht_count[c]),
        .mht_pass_o  (jet_mht_pass[c])
    );
  end

  // CANDIDATE CONDITIONS
  // Both lists of an event come no later than its jet list, so their counts
  // are held beside the jet counts until the masses arrive.
  clus_counts_t eg_count_q;
  clus_counts_t tau_count_q;
  event_tag_t   eg_tag_q;
  event_tag_t   tau_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eg_count_q <= '0;
      eg_tag_q   <= '0;
    end else if (eg_valid_i) begin
      eg_count_q <= clus_counts(eg_list_i, settings_i[eg_tag_i.bank].eg_cond);
      eg_tag_q   <= eg_tag_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tau_count_q <= '0;
      tau_tag_q   <= '0;
    end else if (tau_valid_i) begin
      tau_count_q <= clus_counts(tau_list_i, settings_i[tau_tag_i.bank].tau_cond);
      tau_tag_q   <= tau_tag_i;
    end
  end

  // ITEM TERMS
  typedef struct packed {
    logic jet;
    logic ht;
    logic mht;
    logic mass;
    logic veto;
    logic eg;
    logic tau;
    logic trijet;
    logic jet_mht;
  } item_terms_t;

  item_cfg_t   [N_ITEMS-1:0]                  item_cfg;
  logic        [QFLAG_W-1:0]                  flags;
  item_terms_t [N_ITEMS-1:0]                  term_used;
  item_terms_t [N_ITEMS-1:0]                  term_holds;
  logic        [N_ITEMS-1:0][JET_COUNT_W-1:0] item_jet_mht_count;
  logic        [N_ITEMS-1:0]                  item_mht_pass;
  logic        [N_ITEMS-1:0]                  jet_mht_term;
  logic        [N_ITEMS-1:0]                  item_true;
  logic        [N_ITEMS-1:0]                  item_true_q;

  assign item_cfg = settings_i[masses_tag_i.bank].item;
  assign flags    = cond_event_i.quality.flags;

  // A jet-MHT term never holds in an event below its MHT threshold, whatever
  // the mode, since the direction of a small MHT carries no meaning.
  always_comb begin
    for (int i = 0; i < N_ITEMS; i++) begin
      item_jet_mht_count[i] = jet_mht_count[item_cfg[i].jet_mht_sel];
      item_mht_pass[i] = jet_mht_pass[item_cfg[i].jet_mht_sel];
      jet_mht_term[i] = item_mht_pass[i] &&
          (item_cfg[i].jet_mht_at_most ? item_jet_mht_count[i] <= item_cfg[i].jet_mht_count :
                                         item_jet_mht_count[i] >= item_cfg[i].jet_mht_count);
    end
  end

  always_comb begin
    for (int i = 0; i < N_ITEMS; i++) begin
      term_used[i] = '{
          jet: item_cfg[i].use_jet,
          ht: item_cfg[i].use_ht,
          mht: item_cfg[i].use_mht,
          mass: item_cfg[i].use_mass,
          veto: item_cfg[i].use_veto,
          eg: item_cfg[i].use_eg,
          tau: item_cfg[i].use_tau,
          trijet: item_cfg[i].use_trijet,
          jet_mht: item_cfg[i].use_jet_mht
      };
      term_holds[i] = '{
          jet: jet_count_q[item_cfg[i].jet_sel] >= item_cfg[i].jet_min,
          ht: sums_i.ht_pass[item_cfg[i].ht_sel],
          mht: sums_i.mht_pass[item_cfg[i].mht_sel],
          mass: masses_i.win_count[item_cfg[i].win_sel] >= item_cfg[i].win_min,
          veto: (flags & item_cfg[i].veto_mask) == '0,
          eg: eg_count_q[item_cfg[i].eg_sel] >= item_cfg[i].eg_min,
          tau: tau_count_q[item_cfg[i].tau_sel] >= item_cfg[i].tau_min,
          trijet: trijets_i.win_count[item_cfg[i].trijet_sel] >= item_cfg[i].trijet_min,
          jet_mht: jet_mht_term[i]
      };
      item_true[i] = (term_used[i] != '0) && ((term_holds[i] | ~term_used[i]) == '1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_true_q <= '0;
    end else if (masses_valid_i) begin
      item_true_q <= item_true;
    end
  end

  // PRESCALERS
  // Each excess is loaded with the jet list from the bank of its tag, so the
  // pass bits come from registers in the clock of the masses. The
  // accumulators follow a clock later, from the registered item bits.
  item_cfg_t [N_ITEMS-1:0] list_item_cfg;
  logic      [N_ITEMS-1:0] pass;
  logic                    menu_valid_q;

  assign list_item_cfg = settings_i[list_tag_i.bank].item;

  for (genvar i = 0; i < N_ITEMS; i++) begin : g_item
    vy_prescaler u_prescaler (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .load_i  (list_valid_i),
        .ratio_i (list_item_cfg[i].prescale),
        .update_i(menu_valid_q),
        .true_i  (item_true_q[i]),
        .pass_o  (pass[i])
    );
  end

  // FIRED ITEMS
  logic       [N_ITEMS-1:0] passed;
  logic       [N_ITEMS-1:0] item_mask;
  logic       [N_ITEMS-1:0] fired_q;
  event_tag_t               menu_tag_q;

  assign passed    = item_true & pass;
  assign item_mask = settings_i[masses_tag_i.bank].item_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      menu_valid_q <= 1'b0;
      fired_q      <= '0;
      menu_tag_q   <= '0;
    end else begin
      menu_valid_q <= masses_valid_i;
      if (masses_valid_i) begin
        fired_q    <= passed & ~item_mask;
        menu_tag_q <= masses_tag_i;
      end
    end
  end

  assign menu_valid_o = menu_valid_q;
  assign menu_tag_o   = menu_tag_q;
  assign menu_fired_o = fired_q;

  // ASSERTIONS
  `VY_ASSERT_INIT(a_menu_depth, LAT_MENU == 1)
  `VY_ASSERT(a_sums_with_masses, masses_valid_i == sums_valid_i)
  `VY_ASSERT(a_sums_tag, masses_valid_i |-> sums_tag_i == masses_tag_i)
  `VY_ASSERT(a_trijets_with_masses, masses_valid_i == trijets_valid_i)
  `VY_ASSERT(a_trijets_tag, masses_valid_i |-> trijets_tag_i == masses_tag_i)
  `VY_ASSERT(a_list_tag, masses_valid_i |-> list_tag_q == masses_tag_i)
  `VY_ASSERT(a_eg_tag, masses_valid_i |-> eg_tag_q == masses_tag_i)
  `VY_ASSERT(a_tau_tag, masses_valid_i |-> tau_tag_q == masses_tag_i)
  `VY_ASSERT(a_cond_event_tag, masses_valid_i |-> cond_event_i.tag == masses_tag_i)
  `VY_ASSERT(a_list_spacing, list_valid_i |=> !list_valid_i [* LAT_PAIR - 1])
  // A list in the clock of the masses would reload the excess under the
  // accumulator update of the event.
  `VY_ASSERT(a_list_ahead_of_masses, masses_valid_i |-> !list_valid_i)
  `VY_ASSERT(a_masses_spacing, masses_valid_i |=> !masses_valid_i)
  `VY_ASSERT(a_menu_latency, masses_valid_i |-> ##LAT_MENU menu_valid_o)
  `VY_ASSERT(a_menu_from_masses, menu_valid_o |-> $past(masses_valid_i, LAT_MENU))
  `VY_ASSERT(a_fired_were_true, menu_valid_o |-> (menu_fired_o & ~$past(item_true, LAT_MENU)) == '0)
  for (genvar t = 0; t < N_TRIJET_WINDOWS; t++) begin : g_trijet_assert
    `VY_ASSERT(a_trijet_count_max,
               masses_valid_i |-> trijets_i.win_count[t] <= TRIJET_COUNT_W'(N_TRIPLETS))
  end
  // The MHT threshold is read again from the settings port of the event's bank.
  for (genvar i = 0; i < N_ITEMS; i++) begin : g_item_assert
    `VY_ASSERT(a_jet_mht_needs_mht,
               masses_valid_i && !sums_i.mht_pass[settings_i[masses_tag_i.bank].jet_mht_cond[
                   item_cfg[i].jet_mht_sel].mht_sel] |-> !jet_mht_term[i])
  end
  `VY_ASSERT_KNOWN(a_menu_known, menu_valid_o ? {menu_tag_o, menu_fired_o} : '0)

endmodule
