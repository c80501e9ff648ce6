// Register block: APB4 slave, control and status, settings banks and counters.
`include "vy_assert.svh"

module vy_ctrl
  import vy_pkg::*;
  import vy_reg_pkg::*;
#(
    parameter int unsigned LANE_COUNT_W  = LANE_ERR_W,
    parameter int unsigned EVENT_COUNT_W = 32
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition, no logic does.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // APB4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_STRB_W-1:0] pstrb_i,
    input  logic [APB_PROT_W-1:0] pprot_i,
    output logic                  pready_o,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,

    // Settings of each unit, both banks
    output cond_settings_t     [1:0] cond_settings_o,
    output finder_settings_t   [1:0] finder_settings_o,
    output rho_settings_t      [1:0] rho_settings_o,
    output calib_settings_t    [1:0] calib_settings_o,
    output cluster_settings_t  [1:0] cluster_settings_o,
    output sums_settings_t     [1:0] sums_settings_o,
    output mass_settings_t     [1:0] mass_settings_o,
    output trijet_settings_t   [1:0] trijet_settings_o,
    output menu_settings_t     [1:0] menu_settings_o,
    output throttle_settings_t [1:0] throttle_settings_o,
    output logic                     active_bank_o,

    // Aligner control
    output logic                run_o,
    output logic                resync_o,
    output logic  [N_LANES-1:0] lane_enable_o,
    output logic  [ SLOT_W-1:0] slot_o,
    output bcid_t               orbit_o,
    input  logic                locked_i,
    input  logic                searching_i,

    // Table initialization
    input  logic cond_init_done_i,
    input  logic calib_init_done_i,
    output logic init_done_o,

    // Events and statistics
    input row_ctl_t    release_ctl_i,
    input decision_t   decision_i,
    input link_stats_t link_stats_i,
    input cond_stats_t cond_stats_i,
    input logic        dropped_i,

    // Tables
    output tbl_req_t mask_req_o,
    input  tbl_rsp_t mask_rsp_i,
    output tbl_req_t hot_req_o,
    input  tbl_rsp_t hot_rsp_i,
    output logic     hot_clear_o,
    output tbl_req_t lut_req_o,
    input  tbl_rsp_t lut_rsp_i,
    output tbl_req_t iso_req_o,
    input  tbl_rsp_t iso_rsp_i,

    // Spy buffer
    output logic       spy_arm_o,
    output logic       spy_match_bcid_o,
    output bcid_t      spy_bcid_o,
    input  logic       spy_armed_i,
    input  logic       spy_captured_i,
    input  event_tag_t spy_tag_i,
    output tbl_req_t   spy_req_o,
    input  tbl_rsp_t   spy_rsp_i
);

  // The protection attributes carry nothing this block checks, only the
  // boundary and bank fields of the release row mark an event in flight, and
  // the bank of the captured spy event is not reported.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APB_PROT_W-1:0] unused_pprot;
  row_ctl_t unused_release_ctl;
  logic unused_spy_bank;
  assign unused_pprot = pprot_i;
  assign unused_release_ctl = release_ctl_i;
  assign unused_spy_bank = spy_tag_i.bank;
  /* verilator lint_on UNUSEDSIGNAL */

  // INITIALIZATION
  // Both flags come from registers of other units, so they are combined
  // here into a register, and the result reaches the aligner from a flop.
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= cond_init_done_i && calib_init_done_i;
    end
  end

  assign init_done_o = init_done_q;

  // APB SLAVE
  logic ctrl_write;
  logic stage_write;
  logic ctrl_read;
  logic stage_read;
  logic counter_read;
  logic [COUNTER_IDX_W-1:0] index;
  logic [APB_DATA_W-1:0] wdata;
  logic [APB_DATA_W-1:0] wmask;
  logic [APB_DATA_W-1:0] ctrl_rdata;
  logic [APB_DATA_W-1:0] stage_rdata;
  logic [APB_DATA_W-1:0] counter_rdata;
  logic commit_pending;
  logic [SPY_ADDR_W-1:0] spy_addr_q;
  logic spy_advance;

  vy_ctrl_apb u_apb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pready_o        (pready_o),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .init_done_i     (init_done_q),
      .commit_pending_i(commit_pending),
      .ctrl_write_o    (ctrl_write),
      .stage_write_o   (stage_write),
      .ctrl_read_o     (ctrl_read),
      .stage_read_o    (stage_read),
      .counter_read_o  (counter_read),
      .index_o         (index),
      .wdata_o         (wdata),
      .wmask_o         (wmask),
      .ctrl_rdata_i    (ctrl_rdata),
      .stage_rdata_i   (stage_rdata),
      .counter_rdata_i (counter_rdata),
      .mask_req_o      (mask_req_o),
      .mask_rsp_i      (mask_rsp_i),
      .hot_req_o       (hot_req_o),
      .hot_rsp_i       (hot_rsp_i),
      .lut_req_o       (lut_req_o),
      .lut_rsp_i       (lut_rsp_i),
      .iso_req_o       (iso_req_o),
      .iso_rsp_i       (iso_rsp_i),
      .spy_addr_i      (spy_addr_q),
      .spy_advance_o   (spy_advance),
      .spy_req_o       (spy_req_o),
      .spy_rsp_i       (spy_rsp_i)
  );

  // CONTROL REGISTERS
  localparam int unsigned LANES_HI_W = N_LANES - APB_DATA_W;  // lanes in LANE_ENABLE_HI

  logic [APB_ADDR_W-1:0] ctrl_addr;
  logic pulse_write;
  logic run_q;
  logic resync_q;
  logic commit;
  logic [N_LANES-1:0] lane_enable_q;
  logic [SLOT_W-1:0] slot_q;
  bcid_t orbit_q;
  logic counter_clear_q;
  logic hot_clear_q;

  assign ctrl_addr = APB_ADDR_W'({index[CTRL_IDX_W-1:0], 2'b00});
  assign pulse_write = ctrl_write && wmask[0] && wdata[0];
  assign commit = pulse_write && (ctrl_addr == REG_COMMIT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      lane_enable_q <= '1;
      slot_q <= '0;
      orbit_q <= ORBIT_DEFAULT;
    end else if (ctrl_write) begin
      unique case (ctrl_addr)
        REG_CONTROL: begin
          run_q <= (run_q & ~wmask[CONTROL_RUN]) | (wdata[CONTROL_RUN] & wmask[CONTROL_RUN]);
        end
        REG_LANE_ENABLE_LO: begin
          lane_enable_q[APB_DATA_W-1:0] <= (lane_enable_q[APB_DATA_W-1:0] & ~wmask) |
              (wdata & wmask);
        end
        REG_LANE_ENABLE_HI: begin
          lane_enable_q[N_LANES-1:APB_DATA_W] <= (lane_enable_q[N_LANES-1:APB_DATA_W] &
              ~wmask[LANES_HI_W-1:0]) | (wdata[LANES_HI_W-1:0] & wmask[LANES_HI_W-1:0]);
        end
        REG_SLOT: begin
          slot_q <= (slot_q & ~wmask[SLOT_W-1:0]) | (wdata[SLOT_W-1:0] & wmask[SLOT_W-1:0]);
        end
        REG_ORBIT: begin
          orbit_q <= (orbit_q & ~wmask[BCID_W-1:0]) | (wdata[BCID_W-1:0] & wmask[BCID_W-1:0]);
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resync_q <= 1'b0;
      counter_clear_q <= 1'b0;
      hot_clear_q <= 1'b0;
    end else begin
      resync_q <= pulse_write && (ctrl_addr == REG_RESYNC);
      counter_clear_q <= pulse_write && (ctrl_addr == REG_COUNTER_CLEAR);
      hot_clear_q <= pulse_write && (ctrl_addr == REG_HOT_CLEAR);
    end
  end

  assign run_o = run_q;
  assign resync_o = resync_q;
  assign lane_enable_o = lane_enable_q;
  assign slot_o = slot_q;
  assign orbit_o = orbit_q;
  assign hot_clear_o = hot_clear_q;

  // SPY BUFFER
  logic  spy_arm_q;
  logic  spy_mode_q;
  bcid_t spy_bcid_q;
  logic  spy_addr_write;

  assign spy_addr_write = ctrl_write && (ctrl_addr == REG_SPY_ADDR);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spy_arm_q  <= 1'b0;
      spy_mode_q <= 1'b0;
      spy_bcid_q <= '0;
      spy_addr_q <= '0;
    end else begin
      spy_arm_q <= ctrl_write && (ctrl_addr == REG_SPY_CONTROL) && wmask[SPY_CONTROL_ARM] &&
          wdata[SPY_CONTROL_ARM];
      if (ctrl_write && ctrl_addr == REG_SPY_CONTROL && wmask[SPY_CONTROL_MODE]) begin
        spy_mode_q <= wdata[SPY_CONTROL_MODE];
      end
      if (ctrl_write && ctrl_addr == REG_SPY_BCID) begin
        spy_bcid_q <= (spy_bcid_q & ~wmask[BCID_W-1:0]) | (wdata[BCID_W-1:0] & wmask[BCID_W-1:0]);
      end
      if (spy_addr_write) begin
        spy_addr_q <= (spy_addr_q & ~wmask[SPY_ADDR_W-1:0]) |
            (wdata[SPY_ADDR_W-1:0] & wmask[SPY_ADDR_W-1:0]);
      end else if (spy_advance) begin
        spy_addr_q <= spy_addr_q + 1'b1;
      end
    end
  end

  assign spy_arm_o = spy_arm_q;
  assign spy_match_bcid_o = spy_mode_q;
  assign spy_bcid_o = spy_bcid_q;

  // STATUS AND READ
  logic active_bank;
  logic [N_BUCKETS-1:0] cfg_error;
  logic [APB_DATA_W-1:0] status;
  logic [APB_DATA_W-1:0] spy_status;
  logic [APB_DATA_W-1:0] ctrl_rdata_d;
  logic [APB_DATA_W-1:0] ctrl_rdata_q;

  always_comb begin
    status = '0;
    status[STATUS_INIT_DONE] = init_done_q;
    status[STATUS_LOCKED] = locked_i;
    status[STATUS_SEARCHING] = searching_i;
    status[STATUS_COMMIT_PENDING] = commit_pending;
    status[STATUS_ACTIVE_BANK] = active_bank;

    spy_status = '0;
    spy_status[SPY_STATUS_ARMED] = spy_armed_i;
    spy_status[SPY_STATUS_CAPTURED] = spy_captured_i;
    spy_status[SPY_STATUS_BCID+:BCID_W] = spy_tag_i.bcid;
  end

  always_comb begin
    unique case (ctrl_addr)
      REG_ID: ctrl_rdata_d = ID_VALUE;
      REG_CONTROL: ctrl_rdata_d = 32'(run_q);
      REG_COMMIT: ctrl_rdata_d = 32'(commit_pending);
      REG_STATUS: ctrl_rdata_d = status;
      REG_LANE_ENABLE_LO: ctrl_rdata_d = lane_enable_q[APB_DATA_W-1:0];
      REG_LANE_ENABLE_HI: ctrl_rdata_d = 32'(lane_enable_q[N_LANES-1:APB_DATA_W]);
      REG_SLOT: ctrl_rdata_d = 32'(slot_q);
      REG_ORBIT: ctrl_rdata_d = 32'(orbit_q);
      REG_CFG_ERROR_LO: ctrl_rdata_d = cfg_error[APB_DATA_W-1:0];
      REG_CFG_ERROR_HI: ctrl_rdata_d = 32'(cfg_error[N_BUCKETS-1:APB_DATA_W]);
      REG_SPY_CONTROL: ctrl_rdata_d = 32'(spy_mode_q) << SPY_CONTROL_MODE;
      REG_SPY_BCID: ctrl_rdata_d = 32'(spy_bcid_q);
      REG_SPY_STATUS: ctrl_rdata_d = spy_status;
      REG_SPY_EVENT: ctrl_rdata_d = 32'(spy_tag_i.event_num);
      REG_SPY_ADDR: ctrl_rdata_d = 32'(spy_addr_q);
      default: ctrl_rdata_d = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_rdata_q <= '0;
    end else if (ctrl_read) begin
      ctrl_rdata_q <= ctrl_rdata_d;
    end
  end

  assign ctrl_rdata = ctrl_rdata_q;

  // SETTINGS
  vy_ctrl_stage u_stage (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .write_i            (stage_write),
      .read_i             (stage_read),
      .index_i            (index[STAGE_IDX_W-1:0]),
      .wdata_i            (wdata),
      .wmask_i            (wmask),
      .rdata_o            (stage_rdata),
      .commit_i           (commit),
      .commit_pending_o   (commit_pending),
      .active_bank_o      (active_bank),
      .cond_settings_o    (cond_settings_o),
      .finder_settings_o  (finder_settings_o),
      .rho_settings_o     (rho_settings_o),
      .calib_settings_o   (calib_settings_o),
      .cluster_settings_o (cluster_settings_o),
      .sums_settings_o    (sums_settings_o),
      .mass_settings_o    (mass_settings_o),
      .trijet_settings_o  (trijet_settings_o),
      .menu_settings_o    (menu_settings_o),
      .throttle_settings_o(throttle_settings_o),
      .cfg_error_o        (cfg_error),
      .release_start_i    (release_ctl_i.valid && release_ctl_i.first),
      .release_bank_i     (release_ctl_i.tag.bank),
      .decision_valid_i   (decision_i.valid),
      .decision_bank_i    (decision_i.tag.bank)
  );

  assign active_bank_o = active_bank;

  // COUNTERS
  vy_ctrl_counters #(
      .LANE_COUNT_W (LANE_COUNT_W),
      .EVENT_COUNT_W(EVENT_COUNT_W)
  ) u_counters (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (counter_clear_q),
      .read_i      (counter_read),
      .index_i     (index),
      .rdata_o     (counter_rdata),
      .link_stats_i(link_stats_i),
      .cond_stats_i(cond_stats_i),
      .decision_i  (decision_i),
      .dropped_i   (dropped_i)
  );

  // ASSERTIONS
  `VY_ASSERT(a_resync_one_clock, resync_o |=> !resync_o)
  `VY_ASSERT(a_hot_clear_one_clock, hot_clear_o |=> !hot_clear_o)
  `VY_ASSERT(a_spy_arm_one_clock, spy_arm_o |=> !spy_arm_o)
  `VY_ASSERT(a_commit_not_pending, commit |-> !commit_pending)
`ifdef VY_ASSERTIONS_ON
  // SPY_ADDR wraps from its largest value to 0
  logic [SPY_ADDR_W-1:0] spy_addr_wrap;
  logic spy_addr_step;

  assign spy_addr_wrap = (spy_addr_q == '1) ? '0 : spy_addr_q + 1'b1;
  assign spy_addr_step = spy_advance && !spy_addr_write;

  `VY_ASSERT(a_spy_addr_advance, spy_addr_step |=> spy_addr_q == $past(spy_addr_wrap))
  `VY_ASSERT(a_spy_addr_held, !spy_advance && !spy_addr_write |=> $stable(spy_addr_q))
`endif
  `VY_ASSERT_KNOWN(a_outputs_known, {run_o, resync_o, lane_enable_o, slot_o, orbit_o,
                                     active_bank_o, init_done_o})

endmodule
