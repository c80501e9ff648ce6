// Proof harness: SPY_ADDR advance and wrap, and no register read in the first clock after reset.
module vy_ctrl_formal
  import vy_pkg::*;
  import vy_reg_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              psel_i,
    input logic              penable_i,
    input logic              pwrite_i,
    input logic       [15:0] paddr_i,
    input logic       [31:0] pwdata_i,
    input logic       [ 3:0] pstrb_i,
    input logic              locked_i,
    input logic              searching_i,
    input logic              cond_init_done_i,
    input logic              calib_init_done_i,
    input row_ctl_t          release_ctl_i,
    input decision_t         decision_i,
    input link_stats_t       link_stats_i,
    input cond_stats_t       cond_stats_i,
    input logic              dropped_i,
    input tbl_rsp_t          mask_rsp_i,
    input tbl_rsp_t          hot_rsp_i,
    input tbl_rsp_t          lut_rsp_i,
    input tbl_rsp_t          iso_rsp_i,
    input logic              spy_armed_i,
    input logic              spy_captured_i,
    input event_tag_t        spy_tag_i,
    input tbl_rsp_t          spy_rsp_i
);

  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  cond_settings_t [1:0] settings_cond;
  finder_settings_t [1:0] settings_finder;
  calib_settings_t [1:0] settings_calib;
  cluster_settings_t [1:0] settings_cluster;
  sums_settings_t [1:0] settings_sums;
  mass_settings_t [1:0] settings_mass;
  menu_settings_t [1:0] settings_menu;
  throttle_settings_t [1:0] settings_throttle;
  logic active_bank;
  logic run;
  logic resync;
  logic [N_LANES-1:0] lane_enable;
  logic [SLOT_W-1:0] slot;
  bcid_t orbit;
  tbl_req_t mask_req;
  tbl_req_t hot_req;
  logic hot_clear;
  tbl_req_t lut_req;
  tbl_req_t iso_req;
  logic init_done;
  logic spy_arm;
  logic spy_match_bcid;
  bcid_t spy_bcid;
  tbl_req_t spy_req;

  // The counters are at a small width, they are not under proof here.
  vy_ctrl #(
      .LANE_COUNT_W (2),
      .EVENT_COUNT_W(2)
  ) u_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (3'b000),
      .pready_o           (pready),
      .prdata_o           (prdata),
      .pslverr_o          (pslverr),
      .cond_settings_o    (settings_cond),
      .finder_settings_o  (settings_finder),
      .calib_settings_o   (settings_calib),
      .cluster_settings_o (settings_cluster),
      .sums_settings_o    (settings_sums),
      .mass_settings_o    (settings_mass),
      .menu_settings_o    (settings_menu),
      .throttle_settings_o(settings_throttle),
      .active_bank_o      (active_bank),
      .run_o              (run),
      .resync_o           (resync),
      .lane_enable_o      (lane_enable),
      .slot_o             (slot),
      .orbit_o            (orbit),
      .locked_i           (locked_i),
      .searching_i        (searching_i),
      .cond_init_done_i   (cond_init_done_i),
      .calib_init_done_i  (calib_init_done_i),
      .init_done_o        (init_done),
      .release_ctl_i      (release_ctl_i),
      .decision_i         (decision_i),
      .link_stats_i       (link_stats_i),
      .cond_stats_i       (cond_stats_i),
      .dropped_i          (dropped_i),
      .mask_req_o         (mask_req),
      .mask_rsp_i         (mask_rsp_i),
      .hot_req_o          (hot_req),
      .hot_rsp_i          (hot_rsp_i),
      .hot_clear_o        (hot_clear),
      .lut_req_o          (lut_req),
      .lut_rsp_i          (lut_rsp_i),
      .iso_req_o          (iso_req),
      .iso_rsp_i          (iso_rsp_i),
      .spy_arm_o          (spy_arm),
      .spy_match_bcid_o   (spy_match_bcid),
      .spy_bcid_o         (spy_bcid),
      .spy_armed_i        (spy_armed_i),
      .spy_captured_i     (spy_captured_i),
      .spy_tag_i          (spy_tag_i),
      .spy_req_o          (spy_req),
      .spy_rsp_i          (spy_rsp_i)
  );

  // RESET AT THE START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // ADDRESS ONE CLOCK BEFORE
  localparam logic [SPY_ADDR_W-1:0] SPY_ADDR_LAST = SPY_ADDR_W'(8191);

  logic [SPY_ADDR_W-1:0] addr;
  logic advance;
  logic write;
  logic [SPY_ADDR_W-1:0] addr_q;
  logic advance_q;
  logic write_q;

  assign addr = u_ctrl.spy_addr_q;
  assign advance = u_ctrl.spy_advance;
  assign write = u_ctrl.ctrl_write && u_ctrl.ctrl_addr == REG_SPY_ADDR;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q <= '0;
      advance_q <= 1'b0;
      write_q <= 1'b0;
    end else begin
      addr_q <= addr;
      advance_q <= advance;
      write_q <= write;
    end
  end

  // FIRST CLOCK AFTER RESET
  // The configuration-error flags take their first computed value at the
  // first edge after reset, so their reset value would reach software only
  // through a register read in that clock.
  logic fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
    end else begin
      fresh_q <= 1'b0;
    end
  end

  // PROPERTIES
  logic release_start;

  assign release_start = release_ctl_i.valid && release_ctl_i.first;

  always_comb begin
    if (rst_ni && !first_q) begin
      a_no_read_after_reset : assert (!(fresh_q && u_ctrl.ctrl_read));
      a_spy_addr_advance : assert (!advance_q || write_q
                                   || addr == ((addr_q == SPY_ADDR_LAST) ? '0 : addr_q + 1'b1));
      a_spy_addr_held : assert (advance_q || write_q || addr == addr_q);
      c_spy_addr_wrap : cover (advance_q && !write_q && addr_q == SPY_ADDR_LAST);
      c_copy_at_release_start : cover (u_ctrl.u_stage.copy_q && release_start
                                       && release_ctl_i.tag.bank == u_ctrl.u_stage.active_q);
    end
  end

endmodule
