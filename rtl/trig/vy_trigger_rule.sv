// Trigger rule: at most N accepts in any W consecutive events.
`include "vy_assert.svh"

module vy_trigger_rule
  import vy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      tick_i,    // one clock per event, before its decision
    input logic      accept_i,  // the decision of this event accepted
    input rule_cfg_t cfg_i,

    output logic allow_o
);

  localparam int unsigned DEPTH = 16;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned AGE_W = RULE_WINDOW_W;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // Ages of the last DEPTH accepts in events, newest first. An age stops at
  // its maximum, which is the longest window, so old entries stay exact.
  logic [DEPTH-1:0][AGE_W-1:0] age_q;
  logic [DEPTH-1:0]            used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q  <= '0;
      used_q <= '0;
    end else if (tick_i) begin
      for (int k = 0; k < DEPTH; k++) begin
        if (age_q[k] != AGE_MAX) begin
          age_q[k] <= age_q[k] + AGE_W'(1);
        end
      end
    end else if (accept_i) begin
      age_q  <= {age_q[DEPTH-2:0], AGE_W'(0)};
      used_q <= {used_q[DEPTH-2:0], 1'b1};
    end
  end

  // ALLOW
  // A limit above the history depth acts as the depth and a limit of zero
  // blocks every accept, so the rule never lets more through than programmed.
  logic [RULE_MAX_W-1:0] limit;
  logic [   INDEX_W-1:0] slot;
  logic                  history_allows;

  assign limit = (cfg_i.max_accepts > RULE_MAX_W'(DEPTH)) ? RULE_MAX_W'(DEPTH) : cfg_i.max_accepts;
  assign slot = INDEX_W'(limit - RULE_MAX_W'(1));
  assign history_allows = !used_q[slot] || (age_q[slot] >= cfg_i.window);
  assign allow_o = !cfg_i.enable || ((limit != '0) && history_allows);

  // ASSERTIONS
  logic [DEPTH-1:0] recent;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      recent[k] = used_q[k] && (age_q[k] < cfg_i.window);
    end
  end

  `VY_ASSERT(a_tick_apart_from_accept, !(tick_i && accept_i))
  `VY_ASSERT(a_within_limit, accept_i && cfg_i.enable |-> $countones(recent) < int'(limit))

  for (genvar k = 1; k < DEPTH; k++) begin : g_order
    `VY_ASSERT(a_newest_first, used_q[k] |-> used_q[k-1] && age_q[k-1] <= age_q[k])
  end

endmodule
