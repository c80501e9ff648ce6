// Cover points of the trigger menu terms.
`include "vy_assert.svh"

module vy_menu_cover
  import vy_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input menu_settings_t [1:0] settings_i,
    input logic                 list_valid_i,
    input event_tag_t           list_tag_i,
    input jet_list_t            list_i,
    input sums_t                sums_i,
    input logic                 masses_valid_i,
    input event_tag_t           masses_tag_i,
    input masses_t              masses_i,
    input cond_event_t          cond_event_i,
    input logic                 eg_valid_i,
    input event_tag_t           eg_tag_i,
    input clus_list_t           eg_list_i,
    input logic                 tau_valid_i,
    input event_tag_t           tau_tag_i,
    input clus_list_t           tau_list_i
);

  typedef enum int unsigned {
    TERM_JET,
    TERM_HT,
    TERM_MHT,
    TERM_MASS,
    TERM_VETO,
    TERM_EG,
    TERM_TAU,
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

  // A term decides an item when every other enabled term of the item holds.
  logic [N_TERMS-1:0] decides_pass;
  logic [N_TERMS-1:0] decides_fail;

  always_comb begin
    item_cfg_t cfg;
    logic [N_TERMS-1:0] use_term;
    logic [N_TERMS-1:0] holds;
    decides_pass = '0;
    decides_fail = '0;
    for (int i = 0; i < N_ITEMS; i++) begin
      cfg = settings_i[masses_tag_i.bank].item[i];
      use_term = {
        cfg.use_tau, cfg.use_eg, cfg.use_veto, cfg.use_mass, cfg.use_mht, cfg.use_ht, cfg.use_jet
      };
      holds[TERM_JET] = count_q[cfg.jet_sel] >= cfg.jet_min;
      holds[TERM_HT] = sums_i.ht_pass[cfg.ht_sel];
      holds[TERM_MHT] = sums_i.mht_pass[cfg.mht_sel];
      holds[TERM_MASS] = masses_i.win_count[cfg.win_sel] >= cfg.win_min;
      holds[TERM_VETO] = (cond_event_i.quality.flags & cfg.veto_mask) == '0;
      holds[TERM_EG] = eg_count_q[cfg.eg_sel] >= cfg.eg_min;
      holds[TERM_TAU] = tau_count_q[cfg.tau_sel] >= cfg.tau_min;
      for (int t = 0; t < N_TERMS; t++) begin
        if (use_term[t] && ((holds | ~use_term) | (N_TERMS'(1) << t)) == '1) begin
          if (holds[t]) decides_pass[t] = 1'b1;
          else decides_fail[t] = 1'b1;
        end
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

endmodule

bind vy_menu vy_menu_cover u_cover (.*);
