// Proof harness: every staging read returns the word registered at its own read strobe.
module vy_ctrl_stage_read_formal
  import vy_pkg::*;
  import vy_reg_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               psel_i,
    input logic               penable_i,
    input logic               pwrite_i,
    input logic        [15:0] paddr_i,
    input logic        [31:0] pwdata_i,
    input logic        [ 3:0] pstrb_i,
    input logic               locked_i,
    input logic               searching_i,
    input logic               cond_init_done_i,
    input logic               calib_init_done_i,
    input row_ctl_t           release_ctl_i,
    input decision_t          decision_i,
    input link_stats_t        link_stats_i,
    input cond_stats_t        cond_stats_i,
    input logic               dropped_i,
    input tbl_rsp_t           mask_rsp_i,
    input tbl_rsp_t           hot_rsp_i,
    input tbl_rsp_t           lut_rsp_i,
    input tbl_rsp_t           iso_rsp_i,
    input logic               spy_armed_i,
    input logic               spy_captured_i,
    input event_tag_t         spy_tag_i,
    input tbl_rsp_t           spy_rsp_i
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
  trijet_settings_t [1:0] settings_trijet;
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

  // The counters are at a small width, they are not under proof here, and
  // the APB inputs are free.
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
      .trijet_settings_o  (settings_trijet),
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
  // The reset is asserted in the first clock and free after it.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // READ STROBE
  // The strobe, its index and the staging word at that index, one clock on.
  // The word is kept without a reset of its own.
  logic [COUNTER_IDX_W-1:0] index;
  logic stage_read;
  logic stage_read_q;
  logic [COUNTER_IDX_W-1:0] strobe_index_q;
  logic [APB_DATA_W-1:0] strobe_word_q;

  assign index = u_ctrl.index;
  assign stage_read = u_ctrl.stage_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_read_q   <= 1'b0;
      strobe_index_q <= '0;
    end else begin
      stage_read_q <= stage_read;
      if (stage_read) begin
        strobe_index_q <= index;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && stage_read) begin
      strobe_word_q <= u_ctrl.u_stage.stage_words[index[STAGE_IDX_W-1:0]];
    end
  end

  // READ AND RESPONSE CLOCKS
  logic stage_data;
  logic stage_data_q;

  assign stage_data = (u_ctrl.u_apb.state_q == APB_READ) && (u_ctrl.u_apb.region_q == REGION_STAGE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_data_q <= 1'b0;
    end else begin
      stage_data_q <= stage_data;
    end
  end

  // PROPERTIES
  // The slave takes the staging data only in the clock after a read strobe
  // with the same index, and it is then the word registered at that strobe.
  // The response carries exactly that word, so the reset value of the group
  // read registers never reaches prdata.
  always_comb begin
    if (rst_ni && !first_q) begin
      a_stage_data_after_strobe : assert (!stage_data || (stage_read_q && index == strobe_index_q));
      a_stage_data_word : assert (!stage_data || u_ctrl.stage_rdata == strobe_word_q);
      a_stage_response_word : assert (!(pready && stage_data_q) || prdata == strobe_word_q);
    end
  end

  // COVERS
  // A staging read taken in the first clock after reset from an access phase
  // whose setup phase fell in reset, returning the reset value of
  // JET_MHT_RANGE[0], and a staging read that returns a word written since
  // the reset.
  localparam int unsigned GROUP_IDX_W = 6;  // words of a read group
  localparam int unsigned RANGE_INDEX = stage_index(REG_JET_MHT_BASE + 16'(JET_MHT_RANGE));

  logic fresh_q;
  logic fresh_access_q;
  logic written_q;
  logic fresh_read;
  logic written_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
      fresh_access_q <= 1'b0;
      written_q <= 1'b0;
    end else begin
      fresh_q <= 1'b0;
      if (fresh_q && psel_i && penable_i) begin
        fresh_access_q <= 1'b1;
      end
      if (u_ctrl.stage_write) begin
        written_q <= 1'b1;
      end
    end
  end

  assign fresh_read = pready && stage_data_q && fresh_access_q &&
      (index == COUNTER_IDX_W'(RANGE_INDEX)) && (prdata == STAGE_RESET[RANGE_INDEX]);
  assign written_read = pready && stage_data_q && written_q &&
      (index[STAGE_IDX_W-1:GROUP_IDX_W] != '0) && (prdata != STAGE_RESET[index[STAGE_IDX_W-1:0]]);

  always_comb begin
    if (rst_ni && !first_q) begin
      c_fresh_read : cover (fresh_read);
      c_read_written : cover (written_read);
    end
  end

endmodule
