// Accept throttle: item and readout buckets, trigger rules and DAQ busy.
`include "vy_assert.svh"

module vy_throttle
  import vy_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which Verilator sees as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input throttle_settings_t [1:0] settings_i,

    input logic                     menu_valid_i,
    input event_tag_t               menu_tag_i,
    input logic       [N_ITEMS-1:0] menu_fired_i,

    // Only the tag and the zero-suppressed count are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input cond_event_t cond_event_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic daq_busy_i,

    output decision_t decision_o
);

  localparam int unsigned GLOBAL = N_BUCKETS - 1;

  // DAQ BUSY
  logic busy;

  vy_sync2 u_busy_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(daq_busy_i),
      .sync_o (busy)
  );

  // STAGE 1: EVENT CAPTURE AND SETTINGS
  // The settings the later stages use are taken here from the event's bank,
  // which holds still while the event is in flight. The cost then follows
  // from registers in stage 2, ahead of its first use in stage 3.
  logic        [                 1:0] stage_valid_q;
  event_tag_t                         tag_q;
  logic        [         N_ITEMS-1:0] fired_q;
  logic        [     COST_BASE_W-1:0] cost_base_q;
  logic        [COST_PER_TOWER_W-1:0] cost_per_tower_q;
  logic        [      ZS_COUNT_W-1:0] zs_count_q;
  bucket_cfg_t [       N_BUCKETS-1:0] bucket_cfg_q;
  rule_cfg_t   [         N_RULES-1:0] rule_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q    <= '0;
      tag_q            <= '0;
      fired_q          <= '0;
      cost_base_q      <= '0;
      cost_per_tower_q <= '0;
      zs_count_q       <= '0;
      bucket_cfg_q     <= '0;
      rule_cfg_q       <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[0], menu_valid_i};
      if (menu_valid_i) begin
        tag_q            <= menu_tag_i;
        fired_q          <= menu_fired_i;
        cost_base_q      <= settings_i[menu_tag_i.bank].cost_base;
        cost_per_tower_q <= settings_i[menu_tag_i.bank].cost_per_tower;
        zs_count_q       <= cond_event_i.zs_count;
        bucket_cfg_q     <= settings_i[menu_tag_i.bank].bucket;
        rule_cfg_q       <= settings_i[menu_tag_i.bank].rule;
      end
    end
  end

  // STAGE 2: EVENT COST
  logic [COST_W-1:0] cost;
  logic [COST_W-1:0] cost_q;

  assign cost = COST_W'(cost_base_q) + COST_W'(cost_per_tower_q) * COST_W'(zs_count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cost_q <= '0;
    end else if (stage_valid_q[0]) begin
      cost_q <= cost;
    end
  end

  // STAGES 2 AND 3: BUCKET TICK, THEN DECISION AND CHARGE
  logic                     tick;
  logic                     decide;
  logic [    N_BUCKETS-1:0] enough;
  logic [    N_BUCKETS-1:0] charge;
  logic [      N_RULES-1:0] allow;
  logic [      N_ITEMS-1:0] eligible;
  logic                     global_ok;
  logic                     rules_ok;
  logic                     accept;
  logic [N_VETO_CAUSES-1:0] veto;

  assign tick   = stage_valid_q[0];
  assign decide = stage_valid_q[1];

  for (genvar b = 0; b < N_BUCKETS; b++) begin : g_bucket
    vy_bucket u_bucket (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .tick_i  (tick),
        .credit_i(bucket_cfg_q[b].credit),
        .depth_i (bucket_cfg_q[b].depth),
        .cost_i  (cost_q),
        .charge_i(charge[b]),
        .enough_o(enough[b])
    );
  end

  for (genvar n = 0; n < N_RULES; n++) begin : g_rule
    vy_trigger_rule u_rule (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .tick_i  (tick),
        .accept_i(decide && accept),
        .cfg_i   (rule_cfg_q[n]),
        .allow_o (allow[n])
    );
  end

  assign eligible  = fired_q & enough[N_ITEMS-1:0];
  assign global_ok = enough[GLOBAL];
  assign rules_ok  = &allow;
  assign accept    = (eligible != '0) && global_ok && rules_ok && !busy;
  assign charge    = (decide && accept) ? {1'b1, eligible} : '0;

  always_comb begin
    veto = '0;
    if ((fired_q != '0) && !accept) begin
      veto[VETO_BUSY]    = busy;
      veto[VETO_RULE]    = !rules_ok;
      veto[VETO_GLOBAL]  = !global_ok;
      veto[VETO_NO_ITEM] = eligible == '0;
    end
  end

  // DECISION
  decision_t decision_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_q <= '0;
    end else begin
      decision_q.valid <= decide;
      if (decide) begin
        decision_q.tag      <= tag_q;
        decision_q.accept   <= accept;
        decision_q.fired    <= fired_q;
        decision_q.eligible <= eligible;
        decision_q.veto     <= veto;
      end
    end
  end

  assign decision_o = decision_q;

  // ASSERTIONS
  `VY_ASSERT_INIT(a_throttle_depth, LAT_THROTTLE == 3)
  `VY_ASSERT(a_event_spacing, menu_valid_i |=> !menu_valid_i)
  `VY_ASSERT(a_cond_event_tag, menu_valid_i |-> cond_event_i.tag == menu_tag_i)
  `VY_ASSERT(a_one_decision, menu_valid_i |-> ##LAT_THROTTLE decision_o.valid)
  `VY_ASSERT(a_decision_from_menu, decision_o.valid |-> $past(menu_valid_i, LAT_THROTTLE))
  `VY_ASSERT(a_decision_tag, decision_o.valid |-> decision_o.tag == $past(menu_tag_i, LAT_THROTTLE))
  `VY_ASSERT(
      a_accept_needs_item,
      decision_o.valid && decision_o.accept |-> decision_o.eligible != '0 && decision_o.veto == '0)
  `VY_ASSERT(a_eligible_fired, decision_o.valid |-> (decision_o.eligible & ~decision_o.fired) == '0)
  `VY_ASSERT(
      a_veto_has_cause,
      decision_o.valid && !decision_o.accept && decision_o.fired != '0 |-> decision_o.veto != '0)
  `VY_ASSERT_KNOWN(a_decision_known, decision_o)

endmodule
