// Cover points of the register block.
`include "vy_assert.svh"

module vy_ctrl_cover
  import vy_pkg::*;
  import vy_reg_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             psel_i,
    input logic             penable_i,
    input logic             pwrite_i,
    input logic      [15:0] paddr_i,
    input logic             pready_o,
    input logic             pslverr_o,
    input logic             active_bank_o,
    input rho_settings_t     [1:0] rho_settings_o,
    input finder_settings_t  [1:0] finder_settings_o,
    input cluster_settings_t [1:0] cluster_settings_o,
    input tbl_req_t         iso_req_o,
    input tbl_rsp_t         iso_rsp_i,
    input row_ctl_t         release_ctl_i,
    input decision_t        decision_i,

    // internal to the register block
    input logic [SPY_ADDR_W-1:0] spy_addr_q,
    input logic                  spy_advance,
    input logic                  spy_addr_write
);

  // Events between the release of row 0 and the decision.
  logic [1:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 2'(release_ctl_i.valid && release_ctl_i.first) - 2'(decision_i.valid);
    end
  end

  // Completed writes to the candidate staging words
  logic write_done;
  logic item_cluster_addr;
  logic eg_cond_addr;
  logic tau_cond_addr;

  assign write_done = psel_i && penable_i && pwrite_i && pready_o && !pslverr_o;
  assign item_cluster_addr = paddr_i >= REG_ITEM_BASE &&
      paddr_i < REG_ITEM_BASE + 16'(ITEM_STRIDE * N_ITEMS) && paddr_i[3:0] == 4'(ITEM_CLUSTER);
  assign eg_cond_addr = paddr_i >= REG_EG_COND_BASE &&
      paddr_i < REG_EG_COND_BASE + 16'(4 * N_CLUS_CONDS);
  assign tau_cond_addr = paddr_i >= REG_TAU_COND_BASE &&
      paddr_i < REG_TAU_COND_BASE + 16'(4 * N_CLUS_CONDS);

  // Completed writes to the topology staging words, and accesses past them
  localparam logic [15:0] ITEM_TOPO_END = REG_ITEM_TOPO_BASE + 16'(4 * N_ITEMS);
  localparam logic [15:0] TRIJET_WINDOW_END =
      REG_TRIJET_WINDOW_BASE + 16'(TRIJET_WINDOW_STRIDE * N_TRIJET_WINDOWS);
  localparam logic [15:0] JET_MHT_END = REG_JET_MHT_BASE + 16'(JET_MHT_STRIDE * N_JET_MHT_CONDS);

  logic item_topo_addr;
  logic trijet_window_addr;
  logic jet_mht_addr;
  logic stage_top_addr;

  assign item_topo_addr = paddr_i >= REG_ITEM_TOPO_BASE && paddr_i < ITEM_TOPO_END;
  assign trijet_window_addr = paddr_i >= REG_TRIJET_WINDOW_BASE && paddr_i < TRIJET_WINDOW_END;
  assign jet_mht_addr = paddr_i >= REG_JET_MHT_BASE && paddr_i < JET_MHT_END;
  assign stage_top_addr = paddr_i >= JET_MHT_END && paddr_i < STAGE_END;

  // Completed accesses to the last row of the table windows
  localparam logic [15:0] MASK_LAST_ROW = MASK_WINDOW_BASE + 16'((N_ROWS - 1) << MASK_ROW_LSB);
  localparam logic [15:0] HOT_LAST_ROW = HOT_WINDOW_BASE + 16'((N_ROWS - 1) << HOT_ROW_LSB);

  logic access_done;
  logic mask_last_row_addr;
  logic hot_last_row_addr;
  logic seed_row_addr;

  assign access_done = psel_i && penable_i && pready_o && !pslverr_o;
  assign mask_last_row_addr = paddr_i >= MASK_LAST_ROW && paddr_i < MASK_WINDOW_END;
  assign hot_last_row_addr = paddr_i >= HOT_LAST_ROW;
  assign seed_row_addr = paddr_i == REG_SEED_ROW_MIN || paddr_i == REG_SEED_ROW_MAX;

  // Pile-up settings of the bank a commit has just made active
  logic active_bank_q;
  logic bank_switch;
  logic pu_mode_change;
  logic rho_cap_max;
  logic jet_area_max;
  logic eg_area_max;
  logic tau_area_max;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_bank_q <= 1'b0;
    end else begin
      active_bank_q <= active_bank_o;
    end
  end

  assign bank_switch = active_bank_q != active_bank_o;
  assign pu_mode_change = finder_settings_o[0].pu_mode != finder_settings_o[1].pu_mode;
  assign rho_cap_max = rho_settings_o[active_bank_o].rho_cap == '1;

  always_comb begin
    jet_area_max = 1'b0;
    eg_area_max  = 1'b0;
    tau_area_max = 1'b0;
    for (int row = 0; row < N_ROWS; row++) begin
      jet_area_max |= finder_settings_o[active_bank_o].rho_jet_area[row] == '1;
      eg_area_max  |= cluster_settings_o[active_bank_o].rho_eg_area[row] == '1;
      tau_area_max |= cluster_settings_o[active_bank_o].rho_tau_area[row] == '1;
    end
  end

  `VY_COVER(c_commit_waits, psel_i && penable_i && pwrite_i && paddr_i == REG_COMMIT && !pready_o)
  `VY_COVER(c_commit_under_traffic, $past(active_bank_o) != active_bank_o && in_flight_q != '0)
  `VY_COVER(c_iso_table_write, iso_req_o.req && iso_req_o.write && iso_rsp_i.ack)
  `VY_COVER(c_iso_table_read, iso_req_o.req && !iso_req_o.write && iso_rsp_i.ack)
  `VY_COVER(c_item_cluster_write, write_done && item_cluster_addr)
  `VY_COVER(c_eg_cond_write, write_done && eg_cond_addr)
  `VY_COVER(c_tau_cond_write, write_done && tau_cond_addr)
  `VY_COVER(c_mask_window_last_row, access_done && mask_last_row_addr)
  `VY_COVER(c_hot_window_last_row, access_done && hot_last_row_addr)
  `VY_COVER(c_seed_row_write, write_done && seed_row_addr)
  `VY_COVER(c_item_topo_write, write_done && item_topo_addr)
  `VY_COVER(c_trijet_window_write, write_done && trijet_window_addr)
  `VY_COVER(c_jet_mht_write, write_done && jet_mht_addr)
  `VY_COVER(c_stage_top_unmapped, psel_i && penable_i && pready_o && pslverr_o && stage_top_addr)
  `VY_COVER(c_pu_mode_commit, bank_switch && pu_mode_change)
  `VY_COVER(c_rho_cap_max_commit, bank_switch && rho_cap_max)
  `VY_COVER(c_rho_jet_area_max_commit, bank_switch && jet_area_max)
  `VY_COVER(c_rho_eg_area_max_commit, bank_switch && eg_area_max)
  `VY_COVER(c_rho_tau_area_max_commit, bank_switch && tau_area_max)
  `VY_COVER(c_spy_addr_wrap, spy_advance && !spy_addr_write && spy_addr_q == '1)

endmodule

bind vy_ctrl vy_ctrl_cover u_cover (.*);
