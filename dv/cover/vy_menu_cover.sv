// Cover points of the trigger menu terms.
`include "vy_assert.svh"

module vy_menu_cover
  import vy_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input menu_settings_t [        1:0] settings_i,
    input logic                         list_valid_i,
    input event_tag_t                   list_tag_i,
    input jet_list_t                    list_i,
    input sums_t                        sums_i,
    input logic                         masses_valid_i,
    input event_tag_t                   masses_tag_i,
    input masses_t                      masses_i,
    input trijets_t                     trijets_i,
    input cond_event_t                  cond_event_i,
    input logic                         eg_valid_i,
    input event_tag_t                   eg_tag_i,
    input clus_list_t                   eg_list_i,
    input logic                         tau_valid_i,
    input event_tag_t                   tau_tag_i,
    input clus_list_t                   tau_list_i,
    input logic                         menu_valid_o,
    input event_tag_t                   menu_tag_o,
    input logic           [N_ITEMS-1:0] menu_fired_o
);

  typedef enum int unsigned {
    TERM_JET,
    TERM_HT,
    TERM_MHT,
    TERM_MASS,
    TERM_VETO,
    TERM_EG,
    TERM_TAU,
    TERM_TRIJET,
    TERM_JET_MHT,
    N_TERMS
  } term_e;

  typedef logic [N_CLUS_CONDS-1:0][CLUS_COUNT_W-1:0] clus_counts_t;

  function automatic clus_counts_t clus_counts(input clus_list_t list,
                                               input clus_cond_cfg_t [N_CLUS_CONDS-1:0] conds);
    clus_counts_t count;
    for (int c = 0; c < N_CLUS_CONDS; c++) begin
      count[c] = '0;
      for (int j = 0; j < N_CLUS; j++) begin
        if (list[j].valid && list[j].et >= conds[c].et && list[j].row >= conds[c].eta_min
            && list[j].row <= conds[c].eta_max && (list[j].iso || !conds[c].iso)) begin
          count[c] = count[c] + CLUS_COUNT_W'(1);
        end
      end
    end
    return count;
  endfunction

  // JET CONDITION COUNTS OF THE LIST
  logic [N_JET_CONDS-1:0][JET_COUNT_W-1:0] count_q;

  logic [N_JET_CONDS-1:0][JET_COUNT_W-1:0] count;

  always_comb begin
    jet_cond_cfg_t cond;
    for (int c = 0; c < N_JET_CONDS; c++) begin
      cond = settings_i[list_tag_i.bank].jet_cond[c];
      count[c] = '0;
      for (int j = 0; j < N_JETS; j++) begin
        if (list_i[j].valid && list_i[j].et >= cond.et && list_i[j].row >= cond.eta_min
            && list_i[j].row <= cond.eta_max) begin
          count[c] = count[c] + JET_COUNT_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (list_valid_i) begin
      count_q <= count;
    end
  end

  // CANDIDATE CONDITION COUNTS OF THE LISTS
  clus_counts_t eg_count_q;
  clus_counts_t tau_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eg_count_q  <= '0;
      tau_count_q <= '0;
    end else begin
      if (eg_valid_i) eg_count_q <= clus_counts(eg_list_i, settings_i[eg_tag_i.bank].eg_cond);
      if (tau_valid_i) tau_count_q <= clus_counts(tau_list_i, settings_i[tau_tag_i.bank].tau_cond);
    end
  end

  // JET-MHT CONDITION COUNTS
  // The list is held until the sums arrive. The cuts are also kept without
  // LEAD, to see the jets that LEAD leaves out.
  jet_list_t list_q;
  logic [N_JET_MHT_CONDS-1:0][JET_COUNT_W-1:0] mht_count;
  logic [N_JET_MHT_CONDS-1:0][N_JETS-1:0] in_cuts;
  logic [N_JET_MHT_CONDS-1:0] cond_mht_pass;
  logic [N_JET_MHT_CONDS-1:0] lead_zero_drops;
  logic [N_JET_MHT_CONDS-1:0] lead_above_takes_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q <= '0;
    end else if (list_valid_i) begin
      list_q <= list_i;
    end
  end

  always_comb begin
    jet_mht_cond_cfg_t cond;
    for (int c = 0; c < N_JET_MHT_CONDS; c++) begin
      cond = settings_i[masses_tag_i.bank].jet_mht_cond[c];
      cond_mht_pass[c] = sums_i.mht_pass[cond.mht_sel];
      mht_count[c] = '0;
      for (int j = 0; j < N_JETS; j++) begin
        in_cuts[c][j] = list_q[j].valid && list_q[j].et >= cond.et
            && list_q[j].row >= cond.eta_min && list_q[j].row <= cond.eta_max
            && sums_i.dphi_mht[j] >= cond.dphi_low && sums_i.dphi_mht[j] <= cond.dphi_high;
        if (in_cuts[c][j] && j < int'(cond.lead)) mht_count[c] = mht_count[c] + JET_COUNT_W'(1);
      end
      lead_zero_drops[c] = cond.lead == '0 && in_cuts[c] != '0;
      lead_above_takes_last[c] = cond.lead > LEAD_W'(N_JETS) && in_cuts[c][N_JETS-1];
    end
  end

  `VY_COVER(c_jet_mht0_counts, masses_valid_i && mht_count[0] != '0)
  `VY_COVER(c_jet_mht1_counts, masses_valid_i && mht_count[1] != '0)
  `VY_COVER(c_jet_mht2_counts, masses_valid_i && mht_count[2] != '0)
  `VY_COVER(c_jet_mht3_counts, masses_valid_i && mht_count[3] != '0)
  `VY_COVER(c_jet_mht_lead_zero, masses_valid_i && lead_zero_drops != '0)
  `VY_COVER(c_jet_mht_lead_above_list, masses_valid_i && lead_above_takes_last != '0)

  // A term decides an item when every other enabled term of the item holds.
  logic [N_TERMS-1:0] decides_pass;
  logic [N_TERMS-1:0] decides_fail;
  logic [1:0] jet_mht_decides_pass;  // by JET_MHT_AT_MOST
  logic [1:0] jet_mht_decides_fail;
  logic [1:0] jet_mht_held_by_mht;

  always_comb begin
    item_cfg_t cfg;
    logic [N_TERMS-1:0] use_term;
    logic [N_TERMS-1:0] holds;
    logic [JET_COUNT_W-1:0] jet_mht_count;
    logic count_passes;
    decides_pass = '0;
    decides_fail = '0;
    jet_mht_decides_pass = '0;
    jet_mht_decides_fail = '0;
    jet_mht_held_by_mht = '0;
    for (int i = 0; i < N_ITEMS; i++) begin
      cfg = settings_i[masses_tag_i.bank].item[i];
      use_term = {
        cfg.use_jet_mht,
        cfg.use_trijet,
        cfg.use_tau,
        cfg.use_eg,
        cfg.use_veto,
        cfg.use_mass,
        cfg.use_mht,
        cfg.use_ht,
        cfg.use_jet
      };
      jet_mht_count = mht_count[cfg.jet_mht_sel];
      count_passes = cfg.jet_mht_at_most ? jet_mht_count <= cfg.jet_mht_count
          : jet_mht_count >= cfg.jet_mht_count;
      holds[TERM_JET] = count_q[cfg.jet_sel] >= cfg.jet_min;
      holds[TERM_HT] = sums_i.ht_pass[cfg.ht_sel];
      holds[TERM_MHT] = sums_i.mht_pass[cfg.mht_sel];
      holds[TERM_MASS] = masses_i.win_count[cfg.win_sel] >= cfg.win_min;
      holds[TERM_VETO] = (cond_event_i.quality.flags & cfg.veto_mask) == '0;
      holds[TERM_EG] = eg_count_q[cfg.eg_sel] >= cfg.eg_min;
      holds[TERM_TAU] = tau_count_q[cfg.tau_sel] >= cfg.tau_min;
      holds[TERM_TRIJET] = trijets_i.win_count[cfg.trijet_sel] >= cfg.trijet_min;
      holds[TERM_JET_MHT] = cond_mht_pass[cfg.jet_mht_sel] && count_passes;
      for (int t = 0; t < N_TERMS; t++) begin
        if (use_term[t] && ((holds | ~use_term) | (N_TERMS'(1) << t)) == '1) begin
          if (holds[t]) decides_pass[t] = 1'b1;
          else decides_fail[t] = 1'b1;
        end
      end
      if (use_term[TERM_JET_MHT] && ((holds | ~use_term) | (N_TERMS'(1) << TERM_JET_MHT)) == '1)
      begin
        if (holds[TERM_JET_MHT]) jet_mht_decides_pass[cfg.jet_mht_at_most] = 1'b1;
        else jet_mht_decides_fail[cfg.jet_mht_at_most] = 1'b1;
      end
      if (use_term[TERM_JET_MHT] && count_passes && !cond_mht_pass[cfg.jet_mht_sel]) begin
        jet_mht_held_by_mht[cfg.jet_mht_at_most] = 1'b1;
      end
    end
  end

  `VY_COVER(c_jet_term_passes, masses_valid_i && decides_pass[TERM_JET])
  `VY_COVER(c_jet_term_fails, masses_valid_i && decides_fail[TERM_JET])
  `VY_COVER(c_ht_term_passes, masses_valid_i && decides_pass[TERM_HT])
  `VY_COVER(c_ht_term_fails, masses_valid_i && decides_fail[TERM_HT])
  `VY_COVER(c_mht_term_passes, masses_valid_i && decides_pass[TERM_MHT])
  `VY_COVER(c_mht_term_fails, masses_valid_i && decides_fail[TERM_MHT])
  `VY_COVER(c_mass_term_passes, masses_valid_i && decides_pass[TERM_MASS])
  `VY_COVER(c_mass_term_fails, masses_valid_i && decides_fail[TERM_MASS])
  `VY_COVER(c_veto_term_passes, masses_valid_i && decides_pass[TERM_VETO])
  `VY_COVER(c_veto_term_fails, masses_valid_i && decides_fail[TERM_VETO])
  `VY_COVER(c_eg_term_passes, masses_valid_i && decides_pass[TERM_EG])
  `VY_COVER(c_eg_term_fails, masses_valid_i && decides_fail[TERM_EG])
  `VY_COVER(c_tau_term_passes, masses_valid_i && decides_pass[TERM_TAU])
  `VY_COVER(c_tau_term_fails, masses_valid_i && decides_fail[TERM_TAU])
  `VY_COVER(c_trijet_term_passes, masses_valid_i && decides_pass[TERM_TRIJET])
  `VY_COVER(c_trijet_term_fails, masses_valid_i && decides_fail[TERM_TRIJET])
  `VY_COVER(c_jet_mht_at_least_passes, masses_valid_i && jet_mht_decides_pass[0])
  `VY_COVER(c_jet_mht_at_least_fails, masses_valid_i && jet_mht_decides_fail[0])
  `VY_COVER(c_jet_mht_at_most_passes, masses_valid_i && jet_mht_decides_pass[1])
  `VY_COVER(c_jet_mht_at_most_fails, masses_valid_i && jet_mht_decides_fail[1])
  `VY_COVER(c_jet_mht_at_least_below_mht, masses_valid_i && jet_mht_held_by_mht[0])
  `VY_COVER(c_jet_mht_at_most_below_mht, masses_valid_i && jet_mht_held_by_mht[1])

  // FIRED ITEMS WITH THE NEW TERMS
  // The bank of an event holds still until its result, so the item settings
  // are read with the result.
  logic [N_TRIJET_WINDOWS-1:0] window_fired;
  logic new_terms_alone;

  always_comb begin
    item_cfg_t cfg;
    logic old_terms;
    window_fired = '0;
    new_terms_alone = 1'b0;
    for (int i = 0; i < N_ITEMS; i++) begin
      cfg = settings_i[menu_tag_o.bank].item[i];
      old_terms = cfg.use_jet || cfg.use_ht || cfg.use_mht || cfg.use_mass || cfg.use_veto
          || cfg.use_eg || cfg.use_tau;
      if (menu_fired_o[i] && cfg.use_trijet) window_fired[cfg.trijet_sel] = 1'b1;
      if (menu_fired_o[i] && !old_terms) new_terms_alone = 1'b1;
    end
  end

  `VY_COVER(c_trijet_window0_fires, menu_valid_o && window_fired[0])
  `VY_COVER(c_trijet_window1_fires, menu_valid_o && window_fired[1])
  `VY_COVER(c_trijet_window2_fires, menu_valid_o && window_fired[2])
  `VY_COVER(c_trijet_window3_fires, menu_valid_o && window_fired[3])
  `VY_COVER(c_new_terms_alone_fire, menu_valid_o && new_terms_alone)

endmodule

bind vy_menu vy_menu_cover u_cover (.*);
