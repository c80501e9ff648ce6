// Proof harness: every counter of the register block at its limit, at a small width.
module vy_ctrl_counters_formal
  import vy_pkg::*;
  import vy_reg_pkg::*;
#(
    parameter int unsigned LANE_COUNT_W = 4,
    parameter int unsigned EVENT_COUNT_W = 6,
    parameter int unsigned STEP_W = 2
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            clear_i,
    input logic                            read_i,
    input logic        [COUNTER_IDX_W-1:0] index_i,
    input link_stats_t                     link_stats_i,
    input cond_stats_t                     cond_stats_i,
    input decision_t                       decision_i,
    input logic                            dropped_i
);

  localparam int unsigned N_TOWER_COUNTS = 4;
  localparam int unsigned SUM_W = ((EVENT_COUNT_W > ZS_COUNT_W) ? EVENT_COUNT_W : ZS_COUNT_W) + 1;

  typedef logic [LANE_COUNT_W-1:0] lane_count_t;
  typedef logic [EVENT_COUNT_W-1:0] event_count_t;

  logic [31:0] rdata;

  vy_ctrl_counters #(
      .LANE_COUNT_W (LANE_COUNT_W),
      .EVENT_COUNT_W(EVENT_COUNT_W),
      .STEP_W       (STEP_W)
  ) u_counters (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .read_i      (read_i),
      .index_i     (index_i),
      .rdata_o     (rdata),
      .link_stats_i(link_stats_i),
      .cond_stats_i(cond_stats_i),
      .decision_i  (decision_i),
      .dropped_i   (dropped_i)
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

  // PLAIN SATURATING REFERENCE
  function automatic lane_count_t lane_ref(input lane_count_t count, input logic clear,
                                           input logic hit);
    if (clear) return '0;
    if (hit && count != '1) return count + 1'b1;
    return count;
  endfunction

  function automatic event_count_t event_ref(input event_count_t count, input logic clear,
                                             input logic hit);
    if (clear) return '0;
    if (hit && count != '1) return count + 1'b1;
    return count;
  endfunction

  function automatic event_count_t tower_ref(input event_count_t count, input logic clear,
                                             input logic valid,
                                             input logic [ZS_COUNT_W-1:0] amount);
    logic [SUM_W-1:0] sum;
    sum = SUM_W'(count) + SUM_W'(amount);
    if (clear) return '0;
    if (!valid) return count;
    return (sum > SUM_W'(event_count_t'('1))) ? '1 : EVENT_COUNT_W'(sum);
  endfunction

  // COUNTERS UNDER PROOF
  link_stats_t link;
  cond_stats_t cond;
  lane_count_t [N_LANES-1:0][N_ERR_KINDS-1:0] lane;
  event_count_t [N_TOWER_COUNTS-1:0] tower;
  logic [N_TOWER_COUNTS-1:0][ZS_COUNT_W-1:0] amount;
  event_count_t [N_VETO_CAUSES-1:0] veto;
  event_count_t [N_ITEMS-1:0] fired;
  event_count_t [N_ITEMS-1:0] item_accepted;
  event_count_t decided;
  event_count_t accepted;
  event_count_t dropped;

  assign link = u_counters.link_q;
  assign cond = u_counters.cond_q;
  assign lane = u_counters.lane_err_q;
  assign tower = u_counters.tower_q;
  assign amount = {cond.masks_released, cond.masks_set, cond.saturated, cond.parity_errors};
  assign veto = u_counters.veto_count_q;
  assign fired = u_counters.fired_count_q;
  assign item_accepted = u_counters.item_accepted_count_q;
  assign decided = u_counters.decided_count_q;
  assign accepted = u_counters.accepted_count_q;
  assign dropped = u_counters.dropped_count_q;

  // EXPECTED VALUES, ONE CLOCK LATER
  lane_count_t [N_LANES-1:0][N_ERR_KINDS-1:0] lane_q;
  event_count_t [N_TOWER_COUNTS-1:0] tower_q;
  event_count_t [N_VETO_CAUSES-1:0] veto_q;
  event_count_t [N_ITEMS-1:0] fired_q;
  event_count_t [N_ITEMS-1:0] item_accepted_q;
  event_count_t decided_q;
  event_count_t accepted_q;
  event_count_t dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q <= '0;
      tower_q <= '0;
      veto_q <= '0;
      fired_q <= '0;
      item_accepted_q <= '0;
      decided_q <= '0;
      accepted_q <= '0;
      dropped_q <= '0;
    end else begin
      for (int l = 0; l < N_LANES; l++) begin
        for (int k = 0; k < N_ERR_KINDS; k++) begin
          lane_q[l][k] <= lane_ref(lane[l][k], clear_i,
                                   link.valid && link.verdict[l] == 3'(k + VERDICT_LENGTH));
        end
      end
      for (int n = 0; n < N_TOWER_COUNTS; n++) begin
        tower_q[n] <= tower_ref(tower[n], clear_i, cond.valid, amount[n]);
      end
      for (int c = 0; c < N_VETO_CAUSES; c++) begin
        veto_q[c] <= event_ref(veto[c], clear_i, u_counters.vetoed_q && u_counters.veto_q[c]);
      end
      for (int i = 0; i < N_ITEMS; i++) begin
        fired_q[i] <= event_ref(fired[i], clear_i, u_counters.fired_q[i]);
        item_accepted_q[i] <= event_ref(item_accepted[i], clear_i, u_counters.item_accepted_q[i]);
      end
      decided_q  <= event_ref(decided, clear_i, u_counters.decided_q);
      accepted_q <= event_ref(accepted, clear_i, u_counters.accepted_q);
      dropped_q  <= event_ref(dropped, clear_i, u_counters.dropped_q);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && !first_q) begin
      a_lane_count : assert (lane == lane_q);
      a_tower_count : assert (tower == tower_q);
      a_veto_count : assert (veto == veto_q);
      a_fired_count : assert (fired == fired_q);
      a_item_accepted_count : assert (item_accepted == item_accepted_q);
      a_decided_count : assert (decided == decided_q);
      a_accepted_count : assert (accepted == accepted_q);
      a_dropped_count : assert (dropped == dropped_q);

      // Each kind of counter reaches its limit and is counted at it
      c_lane_limit :
      cover (lane[N_LANES-1][N_ERR_KINDS-1] == '1
                            && link.valid && link.verdict[N_LANES-1] == VERDICT_LATE);
      c_tower_limit : cover (tower[0] == '1 && cond.valid && amount[0] != '0);
      c_decided_limit : cover (decided == '1 && u_counters.decided_q);
      c_fired_limit : cover (fired[N_ITEMS-1] == '1 && u_counters.fired_q[N_ITEMS-1]);
    end
  end

endmodule
