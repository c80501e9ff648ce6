// Cover points of the buckets, the trigger rules and the veto causes.
`include "vy_assert.svh"

module vy_throttle_cover
  import vy_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input throttle_settings_t [1:0] settings_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input cond_event_t              cond_event_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input decision_t                decision_o
);

  localparam int unsigned SUM_W = LEVEL_W + 1;

  // VETO CAUSES
  logic vetoed;

  assign vetoed = decision_o.valid && decision_o.fired != '0 && !decision_o.accept;

  `VY_COVER(c_veto_busy, vetoed && decision_o.veto[VETO_BUSY])
  `VY_COVER(c_veto_rule, vetoed && decision_o.veto[VETO_RULE])
  `VY_COVER(c_veto_global, vetoed && decision_o.veto[VETO_GLOBAL])
  `VY_COVER(c_veto_no_item, vetoed && decision_o.veto[VETO_NO_ITEM])

  // BUCKET LEVELS
  // Levels are rebuilt from the settings, the cost and the decisions: the
  // credit is added in the clock after every event pulse and the cost taken
  // on accept from the global bucket and from every eligible item's bucket.
  logic tick_q;
  bucket_cfg_t [N_BUCKETS-1:0] bucket_cfg;
  logic [COST_W-1:0] cost;
  logic [COST_W-1:0] cost_q;
  logic [N_BUCKETS-1:0][LEVEL_W-1:0] level_q;
  logic [N_BUCKETS-1:0] charged;

  assign bucket_cfg = settings_i[cond_event_i.tag.bank].bucket;
  assign cost = COST_W'(settings_i[cond_event_i.tag.bank].cost_base)
      + COST_W'(settings_i[cond_event_i.tag.bank].cost_per_tower) * COST_W'(cond_event_i.zs_count);
  assign charged = (decision_o.valid && decision_o.accept) ? {1'b1, decision_o.eligible} : '0;

  // Cover points inside a generate loop merge into one in the coverage
  // data, so the loop only forms the conditions and every bucket has
  // cover lines of its own.
  logic [N_BUCKETS-1:0] empty;
  logic [N_BUCKETS-1:0] at_depth;
  logic [N_BUCKETS-1:0] clamps;

  for (genvar b = 0; b < N_BUCKETS; b++) begin : g_bucket
    logic [SUM_W-1:0] credited;
    logic clamp;

    assign credited = SUM_W'(level_q[b]) + SUM_W'(bucket_cfg[b].credit);
    assign clamp = credited > SUM_W'(bucket_cfg[b].depth);
    assign empty[b] = charged[b] && level_q[b] == LEVEL_W'(cost_q);
    assign at_depth[b] = tick_q && bucket_cfg[b].depth != '0
        && (clamp || credited == SUM_W'(bucket_cfg[b].depth));
    assign clamps[b] = tick_q && clamp;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        level_q[b] <= '0;
      end else if (tick_q) begin
        level_q[b] <= clamp ? bucket_cfg[b].depth : LEVEL_W'(credited);
      end else if (charged[b]) begin
        level_q[b] <= (level_q[b] >= LEVEL_W'(cost_q)) ? level_q[b] - LEVEL_W'(cost_q) : '0;
      end
    end
  end

  `VY_COVER(c_item00_empty, empty[0])
  `VY_COVER(c_item01_empty, empty[1])
  `VY_COVER(c_item02_empty, empty[2])
  `VY_COVER(c_item03_empty, empty[3])
  `VY_COVER(c_item04_empty, empty[4])
  `VY_COVER(c_item05_empty, empty[5])
  `VY_COVER(c_item06_empty, empty[6])
  `VY_COVER(c_item07_empty, empty[7])
  `VY_COVER(c_item08_empty, empty[8])
  `VY_COVER(c_item09_empty, empty[9])
  `VY_COVER(c_item10_empty, empty[10])
  `VY_COVER(c_item11_empty, empty[11])
  `VY_COVER(c_item12_empty, empty[12])
  `VY_COVER(c_item13_empty, empty[13])
  `VY_COVER(c_item14_empty, empty[14])
  `VY_COVER(c_item15_empty, empty[15])
  `VY_COVER(c_item16_empty, empty[16])
  `VY_COVER(c_item17_empty, empty[17])
  `VY_COVER(c_item18_empty, empty[18])
  `VY_COVER(c_item19_empty, empty[19])
  `VY_COVER(c_item20_empty, empty[20])
  `VY_COVER(c_item21_empty, empty[21])
  `VY_COVER(c_item22_empty, empty[22])
  `VY_COVER(c_item23_empty, empty[23])
  `VY_COVER(c_item24_empty, empty[24])
  `VY_COVER(c_item25_empty, empty[25])
  `VY_COVER(c_item26_empty, empty[26])
  `VY_COVER(c_item27_empty, empty[27])
  `VY_COVER(c_item28_empty, empty[28])
  `VY_COVER(c_item29_empty, empty[29])
  `VY_COVER(c_item30_empty, empty[30])
  `VY_COVER(c_item31_empty, empty[31])
  `VY_COVER(c_global_empty, empty[32])

  `VY_COVER(c_item00_at_depth, at_depth[0])
  `VY_COVER(c_item01_at_depth, at_depth[1])
  `VY_COVER(c_item02_at_depth, at_depth[2])
  `VY_COVER(c_item03_at_depth, at_depth[3])
  `VY_COVER(c_item04_at_depth, at_depth[4])
  `VY_COVER(c_item05_at_depth, at_depth[5])
  `VY_COVER(c_item06_at_depth, at_depth[6])
  `VY_COVER(c_item07_at_depth, at_depth[7])
  `VY_COVER(c_item08_at_depth, at_depth[8])
  `VY_COVER(c_item09_at_depth, at_depth[9])
  `VY_COVER(c_item10_at_depth, at_depth[10])
  `VY_COVER(c_item11_at_depth, at_depth[11])
  `VY_COVER(c_item12_at_depth, at_depth[12])
  `VY_COVER(c_item13_at_depth, at_depth[13])
  `VY_COVER(c_item14_at_depth, at_depth[14])
  `VY_COVER(c_item15_at_depth, at_depth[15])
  `VY_COVER(c_item16_at_depth, at_depth[16])
  `VY_COVER(c_item17_at_depth, at_depth[17])
  `VY_COVER(c_item18_at_depth, at_depth[18])
  `VY_COVER(c_item19_at_depth, at_depth[19])
  `VY_COVER(c_item20_at_depth, at_depth[20])
  `VY_COVER(c_item21_at_depth, at_depth[21])
  `VY_COVER(c_item22_at_depth, at_depth[22])
  `VY_COVER(c_item23_at_depth, at_depth[23])
  `VY_COVER(c_item24_at_depth, at_depth[24])
  `VY_COVER(c_item25_at_depth, at_depth[25])
  `VY_COVER(c_item26_at_depth, at_depth[26])
  `VY_COVER(c_item27_at_depth, at_depth[27])
  `VY_COVER(c_item28_at_depth, at_depth[28])
  `VY_COVER(c_item29_at_depth, at_depth[29])
  `VY_COVER(c_item30_at_depth, at_depth[30])
  `VY_COVER(c_item31_at_depth, at_depth[31])
  `VY_COVER(c_global_at_depth, at_depth[32])

  `VY_COVER(c_item00_clamps, clamps[0])
  `VY_COVER(c_item01_clamps, clamps[1])
  `VY_COVER(c_item02_clamps, clamps[2])
  `VY_COVER(c_item03_clamps, clamps[3])
  `VY_COVER(c_item04_clamps, clamps[4])
  `VY_COVER(c_item05_clamps, clamps[5])
  `VY_COVER(c_item06_clamps, clamps[6])
  `VY_COVER(c_item07_clamps, clamps[7])
  `VY_COVER(c_item08_clamps, clamps[8])
  `VY_COVER(c_item09_clamps, clamps[9])
  `VY_COVER(c_item10_clamps, clamps[10])
  `VY_COVER(c_item11_clamps, clamps[11])
  `VY_COVER(c_item12_clamps, clamps[12])
  `VY_COVER(c_item13_clamps, clamps[13])
  `VY_COVER(c_item14_clamps, clamps[14])
  `VY_COVER(c_item15_clamps, clamps[15])
  `VY_COVER(c_item16_clamps, clamps[16])
  `VY_COVER(c_item17_clamps, clamps[17])
  `VY_COVER(c_item18_clamps, clamps[18])
  `VY_COVER(c_item19_clamps, clamps[19])
  `VY_COVER(c_item20_clamps, clamps[20])
  `VY_COVER(c_item21_clamps, clamps[21])
  `VY_COVER(c_item22_clamps, clamps[22])
  `VY_COVER(c_item23_clamps, clamps[23])
  `VY_COVER(c_item24_clamps, clamps[24])
  `VY_COVER(c_item25_clamps, clamps[25])
  `VY_COVER(c_item26_clamps, clamps[26])
  `VY_COVER(c_item27_clamps, clamps[27])
  `VY_COVER(c_item28_clamps, clamps[28])
  `VY_COVER(c_item29_clamps, clamps[29])
  `VY_COVER(c_item30_clamps, clamps[30])
  `VY_COVER(c_item31_clamps, clamps[31])
  `VY_COVER(c_global_clamps, clamps[32])

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q <= 1'b0;
      cost_q <= '0;
    end else begin
      tick_q <= cond_event_i.valid;
      if (tick_q) begin
        cost_q <= cost;
      end
    end
  end

  // TRIGGER RULES
  // A rule veto with one rule enabled, and that rule limited to N above
  // zero, is that rule at its count limit.
  rule_cfg_t [N_RULES-1:0] rule_cfg;
  logic [N_RULES-1:0] rule_enabled;

  assign rule_cfg = settings_i[decision_o.tag.bank].rule;

  always_comb begin
    for (int n = 0; n < N_RULES; n++) rule_enabled[n] = rule_cfg[n].enable;
  end

  logic [N_RULES-1:0] at_limit;

  always_comb begin
    for (int n = 0; n < N_RULES; n++) begin
      at_limit[n] = vetoed && decision_o.veto[VETO_RULE] && rule_enabled == N_RULES'(1 << n)
          && rule_cfg[n].max_accepts != '0;
    end
  end

  `VY_COVER(c_rule0_at_limit, at_limit[0])
  `VY_COVER(c_rule1_at_limit, at_limit[1])
  `VY_COVER(c_rule2_at_limit, at_limit[2])
  `VY_COVER(c_rule3_at_limit, at_limit[3])

endmodule

bind vy_throttle vy_throttle_cover u_cover (.*);
