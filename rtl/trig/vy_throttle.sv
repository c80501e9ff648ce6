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

    // Only the valid pulse, the tag and the zero-suppressed count are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input cond_event_t cond_event_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic daq_busy_i,

    output decision_t decision_o
);

  localparam int unsigned GLOBAL = N_BUCKETS - 1;
  localparam int unsigned TICK_LEAD = 3;  // event pulse to the earliest menu result
  localparam int unsigned RESULT_GAP = 5;  // menu result to the next one

  // DAQ BUSY
  logic busy;

  vy_sync2 u_busy_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(daq_busy_i),
      .sync_o (busy)
  );

  // EVENT CAPTURE
  // The conditioner's pulse names the event long before its menu result.
  // Its bank holds still while the event is in flight, so the settings taken
  // here are those the decision and the charge of the event need.
  logic                               tick_q;
  logic        [     COST_BASE_W-1:0] cost_base_q;
  logic        [COST_PER_TOWER_W-1:0] cost_per_tower_q;
  logic        [      ZS_COUNT_W-1:0] zs_count_q;
  bucket_cfg_t [       N_BUCKETS-1:0] bucket_cfg_q;
  rule_cfg_t   [         N_RULES-1:0] rule_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q           <= 1'b0;
      cost_base_q      <= '0;
      cost_per_tower_q <= '0;
      zs_count_q       <= '0;
      bucket_cfg_q     <= '0;
      rule_cfg_q       <= '0;
    end else begin
      tick_q <= cond_event_i.valid;
      if (cond_event_i.valid) begin
        cost_base_q      <= settings_i[cond_event_i.tag.bank].cost_base;
        cost_per_tower_q <= settings_i[cond_event_i.tag.bank].cost_per_tower;
        zs_count_q       <= cond_event_i.zs_count;
        bucket_cfg_q     <= settings_i[cond_event_i.tag.bank].bucket;
        rule_cfg_q       <= settings_i[cond_event_i.tag.bank].rule;
      end
    end
  end

  // EVENT COST
  logic [COST_W-1:0] cost;
  logic [COST_W-1:0] cost_q;

  assign cost = COST_W'(cost_base_q) + COST_W'(cost_per_tower_q) * COST_W'(zs_count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cost_q <= '0;
    end else if (tick_q) begin
      cost_q <= cost;
    end
  end

  // BUCKETS AND RULES
  decision_t                 decision_q;
  logic                      charge_event;
  logic      [N_BUCKETS-1:0] charge;
  logic      [N_BUCKETS-1:0] enough;
  logic      [  N_RULES-1:0] allow;

  assign charge_event = decision_q.valid && decision_q.accept;
  assign charge = charge_event ? {1'b1, decision_q.eligible} : '0;

  for (genvar b = 0; b < N_BUCKETS; b++) begin : g_bucket
    vy_bucket u_bucket (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .tick_i  (tick_q),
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
        .tick_i  (tick_q),
        .accept_i(charge_event),
        .cfg_i   (rule_cfg_q[n]),
        .allow_o (allow[n])
    );
  end

  // SETTLED CHECKS
  // The bucket compares and the rule check are registered in every clock.
  // They settle two clocks after the tick, well before the menu result, and
  // keep the compares out of the accept clock, which starts at the menu port.
  logic [N_BUCKETS-1:0] enough_q;
  logic                 rules_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enough_q   <= '0;
      rules_ok_q <= 1'b0;
    end else begin
      enough_q   <= enough;
      rules_ok_q <= &allow;
    end
  end

  // ACCEPT
  logic [      N_ITEMS-1:0] eligible;
  logic                     global_ok;
  logic                     accept;
  logic [N_VETO_CAUSES-1:0] veto;

  assign eligible  = menu_fired_i & enough_q[N_ITEMS-1:0];
  assign global_ok = enough_q[GLOBAL];
  assign accept    = (eligible != '0) && global_ok && rules_ok_q && !busy;

  always_comb begin
    veto = '0;
    if ((menu_fired_i != '0) && !accept) begin
      veto[VETO_BUSY]    = busy;
      veto[VETO_RULE]    = !rules_ok_q;
      veto[VETO_GLOBAL]  = !global_ok;
      veto[VETO_NO_ITEM] = eligible == '0;
    end
  end

  // DECISION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_q <= '0;
    end else begin
      decision_q.valid <= menu_valid_i;
      if (menu_valid_i) begin
        decision_q.tag      <= menu_tag_i;
        decision_q.accept   <= accept;
        decision_q.fired    <= menu_fired_i;
        decision_q.eligible <= eligible;
        decision_q.veto     <= veto;
      end
    end
  end

  assign decision_o = decision_q;

  // ASSERTIONS
`ifdef VY_ASSERTIONS_ON
  // An event is open from its pulse to its charge, in the clock of its
  // decision. Its tag is kept for the check of the menu result.
  logic       open_q;
  event_tag_t ticked_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      ticked_tag_q <= '0;
    end else if (cond_event_i.valid) begin
      open_q       <= 1'b1;
      ticked_tag_q <= cond_event_i.tag;
    end else if (decision_o.valid) begin
      open_q <= 1'b0;
    end
  end

  `VY_ASSERT(a_menu_needs_event, menu_valid_i |-> open_q)
  `VY_ASSERT(a_ticked_tag, menu_valid_i |-> menu_tag_i == ticked_tag_q)
  `VY_ASSERT(a_checks_settled, menu_valid_i |-> enough_q == enough && rules_ok_q == &allow)
  `VY_ASSERT(a_menu_after_tick, cond_event_i.valid |-> !menu_valid_i [* TICK_LEAD])
  `VY_ASSERT(a_event_after_charge, cond_event_i.valid |-> !open_q)
  `VY_ASSERT(a_result_spacing, menu_valid_i |=> !menu_valid_i [* (RESULT_GAP - 1)])
`endif

  `VY_ASSERT_INIT(a_throttle_depth, LAT_THROTTLE == 1)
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
