// Staging settings, the two settings banks and the commit between them.
`include "vy_assert.svh"

module vy_ctrl_stage
  import vy_pkg::*;
  import vy_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register access
    input  logic                   write_i,
    input  logic                   read_i,
    input  logic [STAGE_IDX_W-1:0] index_i,
    input  logic [ APB_DATA_W-1:0] wdata_i,
    input  logic [ APB_DATA_W-1:0] wmask_i,
    output logic [ APB_DATA_W-1:0] rdata_o,

    // Commit
    input  logic                               commit_i,
    output logic                               commit_pending_o,
    output logic                               active_bank_o,
    output cond_settings_t     [          1:0] cond_settings_o,
    output finder_settings_t   [          1:0] finder_settings_o,
    output rho_settings_t      [          1:0] rho_settings_o,
    output calib_settings_t    [          1:0] calib_settings_o,
    output cluster_settings_t  [          1:0] cluster_settings_o,
    output sums_settings_t     [          1:0] sums_settings_o,
    output mass_settings_t     [          1:0] mass_settings_o,
    output trijet_settings_t   [          1:0] trijet_settings_o,
    output menu_settings_t     [          1:0] menu_settings_o,
    output throttle_settings_t [          1:0] throttle_settings_o,
    output logic               [N_BUCKETS-1:0] cfg_error_o,

    // Events in flight
    input logic release_start_i,
    input logic release_bank_i,
    input logic decision_valid_i,
    input logic decision_bank_i
);

  localparam int unsigned INFLIGHT_W = 2;

  // STAGING WORDS
  stage_words_t stage_words;

  for (genvar i = 0; i < STAGE_WORDS; i++) begin : g_stage
    if (STAGE_IMPL[i] != '0) begin : g_word
      logic [APB_DATA_W-1:0] word_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          word_q <= STAGE_RESET[i];
        end else if (write_i && (index_i == STAGE_IDX_W'(i))) begin
          word_q <= (word_q & ~wmask_i) | (wdata_i & wmask_i);
        end
      end

      // Bits outside the fields are left without load and drop out in synthesis.
      assign stage_words[i] = word_q & STAGE_IMPL[i];
    end else begin : g_hole
      assign stage_words[i] = '0;
    end
  end

  // The read is split in two: each group of 64 words registers its word at
  // the read strobe, and the group is picked by the still stable index in the
  // next clock, when the slave takes the data. Groups without an implemented
  // word have no register and read as zero.
  localparam int unsigned GROUP_WORDS = 64;
  localparam int unsigned GROUP_IDX_W = $clog2(GROUP_WORDS);
  localparam int unsigned READ_GROUPS = STAGE_WORDS / GROUP_WORDS;

  function automatic logic group_mapped(input int unsigned g);
    logic [APB_DATA_W-1:0] bits;
    bits = '0;
    for (int i = 0; i < GROUP_WORDS; i++) bits |= STAGE_IMPL[g*GROUP_WORDS+i];
    return bits != '0;
  endfunction

  `VY_ASSERT_INIT(a_read_groups_whole, READ_GROUPS * GROUP_WORDS == STAGE_WORDS)

  logic [READ_GROUPS-1:0][APB_DATA_W-1:0] group_rdata;

  for (genvar g = 0; g < READ_GROUPS; g++) begin : g_read_group
    if (group_mapped(g)) begin : g_mapped
      logic [GROUP_WORDS-1:0][APB_DATA_W-1:0] group_words;
      logic [APB_DATA_W-1:0] rdata_q;

      assign group_words = stage_words[g*GROUP_WORDS+:GROUP_WORDS];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rdata_q <= '0;
        end else if (read_i) begin
          rdata_q <= group_words[index_i[GROUP_IDX_W-1:0]];
        end
      end

      assign group_rdata[g] = rdata_q;
    end else begin : g_hole
      assign group_rdata[g] = '0;
    end
  end

  assign rdata_o = group_rdata[index_i[STAGE_IDX_W-1:GROUP_IDX_W]];

  // EVENTS IN FLIGHT PER BANK
  logic [1:0][INFLIGHT_W-1:0] inflight_q;

  for (genvar b = 0; b < 2; b++) begin : g_inflight
    logic start;
    logic done;

    assign start = release_start_i && (release_bank_i == 1'(b));
    assign done  = decision_valid_i && (decision_bank_i == 1'(b));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        inflight_q[b] <= '0;
      end else if (start && !done) begin
        inflight_q[b] <= inflight_q[b] + 1'b1;
      end else if (done && !start && inflight_q[b] != '0) begin
        inflight_q[b] <= inflight_q[b] - 1'b1;
      end
    end

    `VY_ASSERT(a_no_underflow, done && !start |-> inflight_q[b] != '0)
    `VY_ASSERT(a_no_overflow, start && !done |-> inflight_q[b] != '1)
  end

  // COMMIT
  // The copy is decided one clock ahead so that the bank load enable starts
  // at a flop. No event can start on the target bank in the copy clock,
  // because an event starts on the bank active in its row 0 clock.
  logic pending_q;
  logic active_q;
  logic target;
  logic copy_q;

  assign target = !active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= 1'b0;
    end else begin
      copy_q <= pending_q && !copy_q && (inflight_q[target] == '0) &&
          !(release_start_i && release_bank_i == target);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      active_q  <= 1'b0;
    end else if (copy_q) begin
      pending_q <= 1'b0;
      active_q  <= target;
    end else if (commit_i) begin
      pending_q <= 1'b1;
    end
  end

  assign commit_pending_o = pending_q;
  assign active_bank_o = active_q;

  // BANKS
  settings_t stage_settings;
  settings_t [1:0] bank_q;

  assign stage_settings = settings_from_stage(stage_words);

  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_q[b] <= settings_default();
      end else if (copy_q && target == 1'(b)) begin
        bank_q[b] <= stage_settings;
      end
    end
  end

  // UNIT SETTINGS
  for (genvar b = 0; b < 2; b++) begin : g_unit_settings
    assign cond_settings_o[b]     = cond_settings(bank_q[b]);
    assign finder_settings_o[b]   = finder_settings(bank_q[b]);
    assign rho_settings_o[b]      = rho_settings(bank_q[b]);
    assign calib_settings_o[b]    = calib_settings(bank_q[b]);
    assign cluster_settings_o[b]  = cluster_settings(bank_q[b]);
    assign sums_settings_o[b]     = sums_settings(bank_q[b]);
    assign mass_settings_o[b]     = mass_settings(bank_q[b]);
    assign trijet_settings_o[b]   = trijet_settings(bank_q[b]);
    assign menu_settings_o[b]     = menu_settings(bank_q[b]);
    assign throttle_settings_o[b] = throttle_settings(bank_q[b]);
  end

  // BUCKET DEPTH CHECK
  // Both banks are checked side by side, so the bank select stays out of the
  // adders. The largest cost is COST_BASE + COST_PER_TOWER * N_TOWERS, built
  // over two stages to keep the adds short. N_TOWERS (4,608) has two bits
  // set, so the product is the sum of two shifted copies of COST_PER_TOWER.
  // The shifts are taken from N_TOWERS, and the initial check stops a tower
  // count that would need a third term.
  localparam int unsigned TOWERS_SHIFT_HIGH = $clog2(N_TOWERS + 1) - 1;
  localparam int unsigned TOWERS_REST = N_TOWERS - (1 << TOWERS_SHIFT_HIGH);
  localparam int unsigned TOWERS_SHIFT_LOW = $clog2(TOWERS_REST + 1) - 1;

  localparam int unsigned MAX_COST =
      (2 ** COST_BASE_W - 1) + (2 ** COST_PER_TOWER_W - 1) * N_TOWERS;  // 1,240,575

  `VY_ASSERT_INIT(
      a_towers_shifts,
      TOWERS_REST != 0 && (1 << TOWERS_SHIFT_HIGH) + (1 << TOWERS_SHIFT_LOW) == N_TOWERS)
  `VY_ASSERT_INIT(a_cost_fits, MAX_COST < 2 ** COST_W)

  logic [1:0][N_BUCKETS-1:0] bank_error_q;

  for (genvar b = 0; b < 2; b++) begin : g_depth_check
    logic [COST_W-1:0] tower_cost_q;
    logic [COST_BASE_W-1:0] base_cost_q;
    logic [COST_W-1:0] max_cost_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tower_cost_q <= '0;
        base_cost_q  <= '0;
        max_cost_q   <= '0;
      end else begin
        tower_cost_q <= (COST_W'(bank_q[b].cost_per_tower) << TOWERS_SHIFT_HIGH) +
            (COST_W'(bank_q[b].cost_per_tower) << TOWERS_SHIFT_LOW);
        base_cost_q <= bank_q[b].cost_base;
        max_cost_q <= COST_W'(base_cost_q) + tower_cost_q;
      end
    end

    // DEPTH < max_cost - 1 + CREDIT, moved to DEPTH + 1 < max_cost + CREDIT
    // so that nothing goes below zero
    for (genvar n = 0; n < N_BUCKETS; n++) begin : g_bucket
      logic [DEPTH_W:0] depth_plus_one;
      logic [DEPTH_W:0] need;

      assign depth_plus_one = (DEPTH_W + 1)'(bank_q[b].bucket[n].depth) + 1'b1;
      assign need = (DEPTH_W + 1)'(max_cost_q) + (DEPTH_W + 1)'(bank_q[b].bucket[n].credit);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          bank_error_q[b][n] <= 1'b0;
        end else begin
          bank_error_q[b][n] <= depth_plus_one < need;
        end
      end
    end
  end

  assign cfg_error_o = bank_error_q[active_q];

  // ASSERTIONS
  `VY_ASSERT(a_copy_only_free_bank, copy_q |-> inflight_q[target] == '0)
  `VY_ASSERT(a_copy_not_on_start, copy_q |-> !(release_start_i && release_bank_i == target))
  `VY_ASSERT(a_start_uses_active,
             release_start_i |-> release_bank_i == active_q || release_bank_i == $past(active_q))
  `VY_ASSERT(a_stage_write_not_pending, write_i |-> !pending_q)
  `VY_ASSERT(a_in_flight_bound, 3'(inflight_q[0]) + 3'(inflight_q[1]) <= 3'd2)
  `VY_COVER(c_commit_waits, pending_q && !copy_q)
  `VY_COVER(c_copy_at_release_start, copy_q && release_start_i)

endmodule
