// Proof harness: the events-in-flight counters of the settings banks.
module vy_ctrl_stage_formal
  import vy_pkg::*;
  import vy_reg_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   write_i,
    input logic                   read_i,
    input logic [STAGE_IDX_W-1:0] index_i,
    input logic [           31:0] wdata_i,
    input logic [           31:0] wmask_i,
    input logic                   commit_i,
    input logic                   release_start_i,
    input logic                   release_bank_i
);

  localparam logic [7:0] AGE_NONE = 8'hFF;
  localparam int unsigned DECIDE_AGE = PHASE_DECISION - PHASE_RELEASE;  // 106

  logic [31:0] rdata;
  logic commit_pending;
  logic active_bank;
  cond_settings_t [1:0] settings_cond;
  finder_settings_t [1:0] settings_finder;
  calib_settings_t [1:0] settings_calib;
  cluster_settings_t [1:0] settings_cluster;
  sums_settings_t [1:0] settings_sums;
  mass_settings_t [1:0] settings_mass;
  menu_settings_t [1:0] settings_menu;
  throttle_settings_t [1:0] settings_throttle;
  logic [N_BUCKETS-1:0] cfg_error;
  logic decision_valid;
  logic decision_bank;

  vy_ctrl_stage u_stage (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .write_i            (write_i),
      .read_i             (read_i),
      .index_i            (index_i),
      .wdata_i            (wdata_i),
      .wmask_i            (wmask_i),
      .rdata_o            (rdata),
      .commit_i           (commit_i),
      .commit_pending_o   (commit_pending),
      .active_bank_o      (active_bank),
      .cond_settings_o    (settings_cond),
      .finder_settings_o  (settings_finder),
      .calib_settings_o   (settings_calib),
      .cluster_settings_o (settings_cluster),
      .sums_settings_o    (settings_sums),
      .mass_settings_o    (settings_mass),
      .menu_settings_o    (settings_menu),
      .throttle_settings_o(settings_throttle),
      .cfg_error_o        (cfg_error),
      .release_start_i    (release_start_i),
      .release_bank_i     (release_bank_i),
      .decision_valid_i   (decision_valid),
      .decision_bank_i    (decision_bank)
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

  // EVENTS AS THE PIPELINE RUNS THEM
  // Releases start at least 81 clocks apart with the active bank of their
  // row 0 clock or the clock before, and each is decided 106 clocks later
  // with its own bank. The staging writes follow the APB rule that no write
  // meets a pending commit.
  logic [7:0] age0_q;
  logic [7:0] age1_q;
  logic bank0_q;
  logic bank1_q;
  logic active_before_q;

  function automatic logic [7:0] age_step(input logic [7:0] age);
    return (age == AGE_NONE) ? AGE_NONE : age + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age0_q <= AGE_NONE;
      age1_q <= AGE_NONE;
      bank0_q <= 1'b0;
      bank1_q <= 1'b0;
      active_before_q <= 1'b0;
    end else begin
      active_before_q <= active_bank;
      if (release_start_i) begin
        age0_q  <= 8'd1;
        bank0_q <= release_bank_i;
        age1_q  <= age_step(age0_q);
        bank1_q <= bank0_q;
      end else begin
        age0_q <= age_step(age0_q);
        age1_q <= age_step(age1_q);
      end
    end
  end

  assign decision_valid = age0_q == 8'(DECIDE_AGE) || age1_q == 8'(DECIDE_AGE);
  assign decision_bank = (age0_q == 8'(DECIDE_AGE)) ? bank0_q : bank1_q;

  always_comb begin
    if (rst_ni && !first_q) begin
      assume (!release_start_i || age0_q >= 8'(EVENT_CLKS));
      assume (!release_start_i || release_bank_i == active_bank
              || release_bank_i == active_before_q);
      assume (!write_i || !commit_pending);
    end
  end

  // EVENTS IN FLIGHT PER BANK
  function automatic logic [1:0] in_flight(input logic [7:0] age0, input logic bank0,
                                           input logic [7:0] age1, input logic bank1,
                                           input logic bank);
    logic one;
    logic two;
    one = age0 >= 8'd1 && age0 <= 8'(DECIDE_AGE) && bank0 == bank;
    two = age1 >= 8'd1 && age1 <= 8'(DECIDE_AGE) && bank1 == bank;
    return 2'(one) + 2'(two);
  endfunction

  logic [1:0][1:0] inflight;
  logic [1:0][1:0] expected;

  assign inflight = u_stage.inflight_q;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      expected[b] = in_flight(age0_q, bank0_q, age1_q, bank1_q, 1'(b));
    end
  end

  // PROPERTIES
  logic target;

  assign target = !u_stage.active_q;

  always_comb begin
    if (rst_ni && !first_q) begin
      a_count_exact : assert (inflight == expected);
      a_count_bound : assert (3'(inflight[0]) + 3'(inflight[1]) <= 3'd2);
      a_never_wraps : assert (inflight[0] != 2'd3 && inflight[1] != 2'd3);
      a_copy_free_bank : assert (!u_stage.copy_q || expected[target] == '0);

      // Invariants that make the proof inductive
      a_ages_apart : assert (age1_q == AGE_NONE || (age0_q != AGE_NONE
                             && 9'(age1_q) >= 9'(age0_q) + 9'(EVENT_CLKS)));
      a_age0_set : assert (age0_q != 8'd0 && age1_q != 8'd0);

      c_two_in_flight : cover (3'(inflight[0]) + 3'(inflight[1]) == 3'd2);
      c_copy_between : cover (u_stage.copy_q && expected[!target] != '0);
      c_copy_at_release_start : cover (u_stage.copy_q && release_start_i);
    end
  end

endmodule
