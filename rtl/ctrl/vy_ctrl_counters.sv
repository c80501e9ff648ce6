// Saturating error, event and item counters of the register block.
`include "vy_assert.svh"

module vy_ctrl_counters
  import vy_pkg::*;
  import vy_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register access
    input  logic                     clear_i,
    input  logic                     read_i,
    input  logic [COUNTER_IDX_W-1:0] index_i,
    output logic [             31:0] rdata_o,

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

  // Counters step in bytes whose carry in is the AND of the bytes below. An
  // area-driven build otherwise turns the increment into one ripple chain as
  // long as the counter, which misses the clock at 32 bits.
  function automatic logic [LANE_ERR_W-1:0] sat_inc16(input logic [LANE_ERR_W-1:0] count);
    logic [LANE_ERR_W-1:0] next;
    next[7:0]  = count[7:0] + 1'b1;
    next[15:8] = count[15:8] + 8'(&count[7:0]);
    return (&count) ? count : next;
  endfunction

  function automatic logic [31:0] sat_inc32(input logic [31:0] count);
    logic [31:0] next;
    logic carry;
    carry = 1'b1;
    for (int b = 0; b < 4; b++) begin
      next[8*b+:8] = count[8*b+:8] + 8'(carry);
      carry = carry & (&count[8*b+:8]);
    end
    return (&count) ? count : next;
  endfunction

  // The amount is added to the low half, and the high half takes the carry.
  function automatic logic [31:0] sat_add32(input logic [31:0] count,
                                            input logic [ZS_COUNT_W-1:0] amount);
    logic [16:0] low;
    logic [16:0] high;
    low  = {1'b0, count[15:0]} + 17'(amount);
    high = {1'b0, count[31:16]} + 17'(low[16]);
    return high[16] ? '1 : {high[15:0], low[15:0]};
  endfunction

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
  logic [N_LANES-1:0][N_ERR_KINDS-1:0][LANE_ERR_W-1:0] lane_err_q;

  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    for (genvar k = 0; k < N_ERR_KINDS; k++) begin : g_kind
      logic hit;

      // Verdict codes 2 to 6 are length, header, crc, overflow and late.
      assign hit = link_q.valid && (link_q.verdict[l] == 3'(k + VERDICT_LENGTH));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          lane_err_q[l][k] <= '0;
        end else if (clear_i) begin
          lane_err_q[l][k] <= '0;
        end else if (hit) begin
          lane_err_q[l][k] <= sat_inc16(lane_err_q[l][k]);
        end
      end
    end
  end

  // TOWER COUNTS
  logic [N_TOWER_COUNTS-1:0][ZS_COUNT_W-1:0] tower_amount;
  logic [N_TOWER_COUNTS-1:0][31:0] tower_q;

  assign tower_amount[TOWER_PARITY] = cond_q.parity_errors;
  assign tower_amount[TOWER_SATURATED] = cond_q.saturated;
  assign tower_amount[TOWER_MASKS_SET] = cond_q.masks_set;
  assign tower_amount[TOWER_MASKS_RELEASED] = cond_q.masks_released;

  for (genvar n = 0; n < N_TOWER_COUNTS; n++) begin : g_tower
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tower_q[n] <= '0;
      end else if (clear_i) begin
        tower_q[n] <= '0;
      end else if (cond_q.valid) begin
        tower_q[n] <= sat_add32(tower_q[n], tower_amount[n]);
      end
    end
  end

  // EVENTS
  logic [31:0] decided_count_q;
  logic [31:0] accepted_count_q;
  logic [31:0] dropped_count_q;
  logic [N_VETO_CAUSES-1:0][31:0] veto_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_count_q  <= '0;
      accepted_count_q <= '0;
      dropped_count_q  <= '0;
    end else if (clear_i) begin
      decided_count_q  <= '0;
      accepted_count_q <= '0;
      dropped_count_q  <= '0;
    end else begin
      if (decided_q) decided_count_q <= sat_inc32(decided_count_q);
      if (accepted_q) accepted_count_q <= sat_inc32(accepted_count_q);
      if (dropped_q) dropped_count_q <= sat_inc32(dropped_count_q);
    end
  end

  for (genvar c = 0; c < N_VETO_CAUSES; c++) begin : g_veto
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        veto_count_q[c] <= '0;
      end else if (clear_i) begin
        veto_count_q[c] <= '0;
      end else if (vetoed_q && veto_q[c]) begin
        veto_count_q[c] <= sat_inc32(veto_count_q[c]);
      end
    end
  end

  // ITEMS
  logic [N_ITEMS-1:0][31:0] fired_count_q;
  logic [N_ITEMS-1:0][31:0] item_accepted_count_q;

  for (genvar i = 0; i < N_ITEMS; i++) begin : g_item
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fired_count_q[i] <= '0;
        item_accepted_count_q[i] <= '0;
      end else if (clear_i) begin
        fired_count_q[i] <= '0;
        item_accepted_count_q[i] <= '0;
      end else begin
        if (fired_q[i]) fired_count_q[i] <= sat_inc32(fired_count_q[i]);
        if (item_accepted_q[i]) item_accepted_count_q[i] <= sat_inc32(item_accepted_count_q[i]);
      end
    end
  end

  // READ
  // Each counter group registers its word at the read strobe, and the group
  // is picked by the still stable index in the next clock, when the slave
  // takes the data.
  logic [2**LANE_W-1:0][7:0][LANE_ERR_W-1:0] lane_err_view;
  logic [LANE_ERR_W-1:0] lane_rdata_q;
  logic [31:0] fired_rdata_q;
  logic [31:0] item_accepted_rdata_q;
  logic [31:0] event_rdata_d;
  logic [31:0] event_rdata_q;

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
      lane_rdata_q <= lane_err_view[index_i[3+:LANE_W]][index_i[2:0]];
      fired_rdata_q <= fired_count_q[index_i[4:0]];
      item_accepted_rdata_q <= item_accepted_count_q[index_i[4:0]];
      event_rdata_q <= event_rdata_d;
    end
  end

  always_comb begin
    if (index_i < CNT_PARITY) begin
      rdata_o = 32'(lane_rdata_q);
    end else if (index_i >= CNT_ITEM_ACCEPTED) begin
      rdata_o = item_accepted_rdata_q;
    end else if (index_i >= CNT_ITEM_FIRED) begin
      rdata_o = fired_rdata_q;
    end else begin
      rdata_o = event_rdata_q;
    end
  end

  // ASSERTIONS
  `VY_ASSERT(a_read_mapped, read_i |-> counter_mapped(index_i))
  `VY_ASSERT_KNOWN(a_stats_valid_known, {link_stats_i.valid, cond_stats_i.valid, dropped_i})
  `VY_COVER(c_clear_meets_event, clear_i && (decided_q || link_q.valid || cond_q.valid))

endmodule
