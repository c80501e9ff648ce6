// Saturating error, event and item counters of the register block.
`include "vy_assert.svh"

module vy_ctrl_counters
  import vy_pkg::*;
  import vy_reg_pkg::*;
#(
    parameter int unsigned LANE_COUNT_W = LANE_ERR_W,
    parameter int unsigned EVENT_COUNT_W = 32,
    parameter int unsigned STEP_W = 8  // carry chunk of an increment
) (
    input logic clk_i,
    input logic rst_ni,

    // Register access
    input  logic                     clear_i,
    input  logic                     read_i,
    input  logic [COUNTER_IDX_W-1:0] index_i,
    output logic [   APB_DATA_W-1:0] rdata_o,

    // Statistics
    input link_stats_t link_stats_i,
    input cond_stats_t cond_stats_i,
    input decision_t   decision_i,
    input logic        dropped_i
);

  localparam int unsigned N_TOWER_COUNTS = 4;
  localparam int unsigned TOWER_PARITY = 0;
  localparam int unsigned TOWER_SATURATED = 1;
  localparam int unsigned TOWER_MASKS_SET = 2;
  localparam int unsigned TOWER_MASKS_RELEASED = 3;

  localparam int unsigned LOW_W = EVENT_COUNT_W / 2;  // tower amounts are added here

  typedef logic [LANE_COUNT_W-1:0] lane_count_t;
  typedef logic [EVENT_COUNT_W-1:0] event_count_t;

  // The event tag of a decision is not counted.
  /* verilator lint_off UNUSEDSIGNAL */
  event_tag_t unused_tag;
  assign unused_tag = decision_i.tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // INPUT REGISTERS
  link_stats_t link_q;
  cond_stats_t cond_q;
  logic decided_q;
  logic accepted_q;
  logic vetoed_q;
  logic [N_ITEMS-1:0] fired_q;
  logic [N_ITEMS-1:0] item_accepted_q;
  logic [N_VETO_CAUSES-1:0] veto_q;
  logic dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_q <= '0;
      cond_q <= '0;
      decided_q <= 1'b0;
      accepted_q <= 1'b0;
      vetoed_q <= 1'b0;
      fired_q <= '0;
      item_accepted_q <= '0;
      veto_q <= '0;
      dropped_q <= 1'b0;
    end else begin
      link_q <= link_stats_i;
      cond_q <= cond_stats_i;
      decided_q <= decision_i.valid;
      accepted_q <= decision_i.valid && decision_i.accept;
      vetoed_q <= decision_i.valid && !decision_i.accept && (decision_i.fired != '0);
      fired_q <= decision_i.valid ? decision_i.fired : '0;
      item_accepted_q <= (decision_i.valid && decision_i.accept) ? decision_i.eligible : '0;
      veto_q <= decision_i.veto;
      dropped_q <= dropped_i;
    end
  end

  // LANE ERRORS
  lane_count_t [N_LANES-1:0][N_ERR_KINDS-1:0] lane_err_q;

  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    for (genvar k = 0; k < N_ERR_KINDS; k++) begin : g_kind
      logic hit;
      lane_count_t next;

      // Verdict codes 2 to 6 are length, header, crc, overflow and late.
      assign hit = link_q.valid && (link_q.verdict[l] == 3'(k + VERDICT_LENGTH));

      vy_sat_add #(
          .WIDTH   (LANE_COUNT_W),
          .AMOUNT_W(1),
          .LOW_W   (STEP_W),
          .STEP_W  (STEP_W)
      ) u_inc (
          .count_i (lane_err_q[l][k]),
          .amount_i(1'b1),
          .count_o (next)
      );

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          lane_err_q[l][k] <= '0;
        end else if (clear_i) begin
          lane_err_q[l][k] <= '0;
        end else if (hit) begin
          lane_err_q[l][k] <= next;
        end
      end
    end
  end

  // TOWER COUNTS
  logic [N_TOWER_COUNTS-1:0][ZS_COUNT_W-1:0] tower_amount;
  event_count_t [N_TOWER_COUNTS-1:0] tower_q;

  assign tower_amount[TOWER_PARITY] = cond_q.parity_errors;
  assign tower_amount[TOWER_SATURATED] = cond_q.saturated;
  assign tower_amount[TOWER_MASKS_SET] = cond_q.masks_set;
  assign tower_amount[TOWER_MASKS_RELEASED] = cond_q.masks_released;

  for (genvar n = 0; n < N_TOWER_COUNTS; n++) begin : g_tower
    event_count_t next;

    vy_sat_add #(
        .WIDTH   (EVENT_COUNT_W),
        .AMOUNT_W(ZS_COUNT_W),
        .LOW_W   (LOW_W),
        .STEP_W  (STEP_W)
    ) u_add (
        .count_i (tower_q[n]),
        .amount_i(tower_amount[n]),
        .count_o (next)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tower_q[n] <= '0;
      end else if (clear_i) begin
        tower_q[n] <= '0;
      end else if (cond_q.valid) begin
        tower_q[n] <= next;
      end
    end
  end

  // EVENTS, VETOES AND ITEMS
  // Every counter that steps by one per event is one of these.
  localparam int unsigned EVENT_DECIDED = 0;
  localparam int unsigned EVENT_ACCEPTED = 1;
  localparam int unsigned EVENT_DROPPED = 2;
  localparam int unsigned EVENT_VETO = 3;
  localparam int unsigned EVENT_FIRED = EVENT_VETO + N_VETO_CAUSES;
  localparam int unsigned EVENT_ITEM_ACCEPTED = EVENT_FIRED + N_ITEMS;
  localparam int unsigned N_EVENT_COUNTS = EVENT_ITEM_ACCEPTED + N_ITEMS;

  event_count_t [N_EVENT_COUNTS-1:0] event_count_q;
  logic [N_EVENT_COUNTS-1:0] event_hit;
  event_count_t decided_count_q;
  event_count_t accepted_count_q;
  event_count_t dropped_count_q;
  event_count_t [N_VETO_CAUSES-1:0] veto_count_q;
  event_count_t [N_ITEMS-1:0] fired_count_q;
  event_count_t [N_ITEMS-1:0] item_accepted_count_q;

  assign event_hit[EVENT_DECIDED] = decided_q;
  assign event_hit[EVENT_ACCEPTED] = accepted_q;
  assign event_hit[EVENT_DROPPED] = dropped_q;
  assign event_hit[EVENT_FIRED+:N_ITEMS] = fired_q;
  assign event_hit[EVENT_ITEM_ACCEPTED+:N_ITEMS] = item_accepted_q;

  for (genvar c = 0; c < N_VETO_CAUSES; c++) begin : g_veto
    assign event_hit[EVENT_VETO+c] = vetoed_q && veto_q[c];
  end

  for (genvar e = 0; e < N_EVENT_COUNTS; e++) begin : g_event
    event_count_t next;

    vy_sat_add #(
        .WIDTH   (EVENT_COUNT_W),
        .AMOUNT_W(1),
        .LOW_W   (STEP_W),
        .STEP_W  (STEP_W)
    ) u_inc (
        .count_i (event_count_q[e]),
        .amount_i(1'b1),
        .count_o (next)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        event_count_q[e] <= '0;
      end else if (clear_i) begin
        event_count_q[e] <= '0;
      end else if (event_hit[e]) begin
        event_count_q[e] <= next;
      end
    end
  end

  assign decided_count_q = event_count_q[EVENT_DECIDED];
  assign accepted_count_q = event_count_q[EVENT_ACCEPTED];
  assign dropped_count_q = event_count_q[EVENT_DROPPED];
  assign veto_count_q = event_count_q[EVENT_VETO+:N_VETO_CAUSES];
  assign fired_count_q = event_count_q[EVENT_FIRED+:N_ITEMS];
  assign item_accepted_count_q = event_count_q[EVENT_ITEM_ACCEPTED+:N_ITEMS];

  // READ
  // Each counter group registers its word at the read strobe, and the group
  // is picked by the still stable index in the next clock, when the slave
  // takes the data.
  lane_count_t [2**LANE_W-1:0][2**ERR_KIND_W-1:0] lane_err_view;
  lane_count_t lane_rdata_q;
  logic [APB_DATA_W-1:0] fired_rdata_q;
  logic [APB_DATA_W-1:0] item_accepted_rdata_q;
  logic [APB_DATA_W-1:0] event_rdata_d;
  logic [APB_DATA_W-1:0] event_rdata_q;

  // Lane counters are padded to a power of two in both dimensions, so that an
  // unmapped index reads zero instead of running past the array.
  always_comb begin
    lane_err_view = '0;
    for (int l = 0; l < N_LANES; l++) begin
      for (int k = 0; k < N_ERR_KINDS; k++) begin
        lane_err_view[l][k] = lane_err_q[l][k];
      end
    end
  end

  always_comb begin
    unique case (index_i)
      CNT_PARITY: event_rdata_d = tower_q[TOWER_PARITY];
      CNT_SATURATED: event_rdata_d = tower_q[TOWER_SATURATED];
      CNT_MASKS_SET: event_rdata_d = tower_q[TOWER_MASKS_SET];
      CNT_MASKS_RELEASED: event_rdata_d = tower_q[TOWER_MASKS_RELEASED];
      CNT_DECIDED: event_rdata_d = decided_count_q;
      CNT_ACCEPTED: event_rdata_d = accepted_count_q;
      CNT_DROPPED: event_rdata_d = dropped_count_q;
      CNT_VETO + 0: event_rdata_d = veto_count_q[0];
      CNT_VETO + 1: event_rdata_d = veto_count_q[1];
      CNT_VETO + 2: event_rdata_d = veto_count_q[2];
      CNT_VETO + 3: event_rdata_d = veto_count_q[3];
      default: event_rdata_d = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_rdata_q <= '0;
      fired_rdata_q <= '0;
      item_accepted_rdata_q <= '0;
      event_rdata_q <= '0;
    end else if (read_i) begin
      lane_rdata_q <= lane_err_view[index_i[ERR_KIND_W+:LANE_W]][index_i[ERR_KIND_W-1:0]];
      fired_rdata_q <= APB_DATA_W'(fired_count_q[index_i[ITEM_IDX_W-1:0]]);
      item_accepted_rdata_q <= APB_DATA_W'(item_accepted_count_q[index_i[ITEM_IDX_W-1:0]]);
      event_rdata_q <= event_rdata_d;
    end
  end

  always_comb begin
    if (index_i < CNT_PARITY) begin
      rdata_o = APB_DATA_W'(lane_rdata_q);
    end else if (index_i >= CNT_ITEM_ACCEPTED) begin
      rdata_o = item_accepted_rdata_q;
    end else if (index_i >= CNT_ITEM_FIRED) begin
      rdata_o = fired_rdata_q;
    end else begin
      rdata_o = event_rdata_q;
    end
  end

  // ASSERTIONS
`ifdef VY_ASSERTIONS_ON
  // Every counter against a plain saturating count of its statistic, one
  // clock later. The clear wins over a count in the same clock.
  localparam int unsigned REF_SUM_W = ((EVENT_COUNT_W > ZS_COUNT_W) ? EVENT_COUNT_W : ZS_COUNT_W) + 1;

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
    logic [REF_SUM_W-1:0] sum;
    sum = REF_SUM_W'(count) + REF_SUM_W'(amount);
    if (clear) return '0;
    if (!valid) return count;
    return (sum > REF_SUM_W'(event_count_t'('1))) ? '1 : EVENT_COUNT_W'(sum);
  endfunction

  for (genvar l = 0; l < N_LANES; l++) begin : g_lane_check
    for (genvar k = 0; k < N_ERR_KINDS; k++) begin : g_kind_check
      `VY_ASSERT(a_lane_count, lane_err_q[l][k] == $past(
                 lane_ref(
                     lane_err_q[l][k],
                     clear_i,
                     link_q.valid && (link_q.verdict[l] == 3'(k + VERDICT_LENGTH))
                 )
                 ))
    end
  end

  for (genvar n = 0; n < N_TOWER_COUNTS; n++) begin : g_tower_check
    `VY_ASSERT(a_tower_count, tower_q[n] == $past(
               tower_ref(tower_q[n], clear_i, cond_q.valid, tower_amount[n])))
  end

  for (genvar c = 0; c < N_VETO_CAUSES; c++) begin : g_veto_check
    `VY_ASSERT(a_veto_count, veto_count_q[c] == $past(
               event_ref(veto_count_q[c], clear_i, vetoed_q && veto_q[c])))
  end

  for (genvar i = 0; i < N_ITEMS; i++) begin : g_item_check
    `VY_ASSERT(a_fired_count, fired_count_q[i] == $past(
               event_ref(fired_count_q[i], clear_i, fired_q[i])))
    `VY_ASSERT(a_item_accepted_count, item_accepted_count_q[i] == $past(
               event_ref(item_accepted_count_q[i], clear_i, item_accepted_q[i])))
  end

  `VY_ASSERT(a_decided_count, decided_count_q == $past(event_ref(
                                                           decided_count_q, clear_i, decided_q)))
  `VY_ASSERT(a_accepted_count, accepted_count_q == $past(event_ref(accepted_count_q, clear_i,
                                                                   accepted_q)))
  `VY_ASSERT(a_dropped_count, dropped_count_q == $past(event_ref(
                                                           dropped_count_q, clear_i, dropped_q)))
`endif

  `VY_ASSERT(a_read_mapped, read_i |-> counter_mapped(index_i))
  `VY_ASSERT_KNOWN(a_stats_valid_known, {link_stats_i.valid, cond_stats_i.valid, dropped_i})
  `VY_COVER(c_clear_meets_event, clear_i && (decided_q || link_q.valid || cond_q.valid))

endmodule
