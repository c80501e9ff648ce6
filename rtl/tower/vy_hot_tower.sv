// Hot-tower monitor: occupancy counts and auto-mask bits of every tower.
`include "vy_assert.svh"

module vy_hot_tower
  import vy_pkg::*;
  import vy_tower_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition, no logic does.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input hot_settings_t [1:0] settings_i,

    // Raw row stream
    input logic                   row_valid_i,
    input logic                   row_first_i,
    input row_t                   row_i,
    input logic                   row_bank_i,
    input tower_row_t             row_towers_i,
    input logic       [N_PHI-1:0] hold_i,        // zeroed lane or parity error
    input logic                   hot_clear_i,

    output logic [N_PHI-1:0] auto_mask_o,     // one clock after the row
    output logic [N_PHI-1:0] mask_set_o,      // three clocks after the row
    output logic [N_PHI-1:0] mask_released_o, // three clocks after the row

    // Table port, read only
    input  tbl_req_t hot_req_i,
    output tbl_rsp_t hot_rsp_o,

    output logic init_done_o
);

  // INITIAL CLEAR
  logic [HOT_BANK_ADDR_W-1:0] sweep_addr;
  logic init_done;

  vy_init_sweep #(
      .DEPTH (HOT_BANK_DEPTH),
      .ADDR_W(HOT_BANK_ADDR_W)
  ) u_sweep (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .addr_o(sweep_addr),
      .done_o(init_done)
  );

  assign init_done_o = init_done;

  // CLEAR REQUEST
  // A pulse arms the clear for the next event whose row 0 enters after it.
  logic clear_pending_q;
  logic event_clear_q;
  logic row_clear;

  assign row_clear = (row_valid_i && row_first_i) ? clear_pending_q : event_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_pending_q <= 1'b0;
      event_clear_q   <= 1'b0;
    end else begin
      if (hot_clear_i) begin
        clear_pending_q <= 1'b1;
      end else if (row_valid_i && row_first_i) begin
        clear_pending_q <= 1'b0;
      end
      if (row_valid_i && row_first_i) begin
        event_clear_q <= clear_pending_q;
      end
    end
  end

  // STAGE 0: FIRE AND READ
  tower_et_t hot_threshold0;
  logic [N_PHI-1:0] fire0;

  assign hot_threshold0 = settings_i[row_bank_i].hot_threshold;

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      fire0[p] = row_towers_i[p].sat || (row_towers_i[p].et >= hot_threshold0);
    end
  end

  logic s1_valid_q;
  row_t s1_row_q;
  logic s1_bank_q;
  logic s1_clear_q;
  logic [N_PHI-1:0] s1_fire_q;
  logic [N_PHI-1:0] s1_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_row_q   <= '0;
      s1_bank_q  <= 1'b0;
      s1_clear_q <= 1'b0;
      s1_fire_q  <= '0;
      s1_hold_q  <= '0;
    end else begin
      s1_valid_q <= row_valid_i;
      if (row_valid_i) begin
        s1_row_q   <= row_i;
        s1_bank_q  <= row_bank_i;
        s1_clear_q <= row_clear;
        s1_fire_q  <= fire0;
        s1_hold_q  <= hold_i;
      end
    end
  end

  // STAGE 1: COUNT STEP
  hot_row_t [HOT_BANKS-1:0] bank_rdata;
  hot_row_t old_row;
  logic hot_enable1;
  logic [HOT_COUNT_W-1:0] hot_rise1;
  logic [HOT_COUNT_W-1:0] hot_fall1;
  logic [N_PHI-1:0][HOT_COUNT_W-1:0] count1;

  assign old_row = bank_rdata[s1_row_q[0]];
  assign hot_enable1 = settings_i[s1_bank_q].hot_enable;
  assign hot_rise1 = settings_i[s1_bank_q].hot_rise;
  assign hot_fall1 = settings_i[s1_bank_q].hot_fall;

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      auto_mask_o[p] = old_row[p].mask && hot_enable1;
    end
  end

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      logic [HOT_COUNT_W:0] up;
      logic [HOT_COUNT_W:0] down;
      up   = {1'b0, old_row[p].count} + {1'b0, hot_rise1};
      down = {1'b0, old_row[p].count} - {1'b0, hot_fall1};
      if (s1_hold_q[p]) begin
        count1[p] = old_row[p].count;
      end else if (s1_fire_q[p]) begin
        count1[p] = up[HOT_COUNT_W] ? HOT_COUNT_MAX : up[HOT_COUNT_W-1:0];
      end else begin
        count1[p] = down[HOT_COUNT_W] ? '0 : down[HOT_COUNT_W-1:0];
      end
    end
  end

  logic s2_valid_q;
  row_t s2_row_q;
  logic s2_bank_q;
  logic s2_clear_q;
  logic [N_PHI-1:0] s2_hold_q;
  logic [N_PHI-1:0] s2_old_mask_q;
  logic [N_PHI-1:0][HOT_COUNT_W-1:0] s2_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q    <= 1'b0;
      s2_row_q      <= '0;
      s2_bank_q     <= 1'b0;
      s2_clear_q    <= 1'b0;
      s2_hold_q     <= '0;
      s2_old_mask_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_row_q   <= s1_row_q;
        s2_bank_q  <= s1_bank_q;
        s2_clear_q <= s1_clear_q;
        s2_hold_q  <= s1_hold_q;
        for (int p = 0; p < N_PHI; p++) begin
          s2_old_mask_q[p] <= old_row[p].mask;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_count_q <= count1;
    end
  end

  // STAGE 2: HYSTERESIS
  logic hot_enable2;
  logic [HOT_COUNT_W-1:0] mask_level2;
  logic [HOT_COUNT_W-1:0] release_level2;
  logic write2;
  hot_row_t new_row;
  logic [N_PHI-1:0] set2;
  logic [N_PHI-1:0] released2;

  assign hot_enable2 = settings_i[s2_bank_q].hot_enable;
  assign mask_level2 = settings_i[s2_bank_q].hot_mask_level;
  assign release_level2 = settings_i[s2_bank_q].hot_release_level;

  // HOT_ENABLE clear skips the write-back, so the memory holds. A clear
  // request still writes, so that software sees zeros after it.
  assign write2 = s2_valid_q && (hot_enable2 || s2_clear_q);

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      new_row[p].count = s2_count_q[p];
      if (s2_hold_q[p]) begin
        new_row[p].mask = s2_old_mask_q[p];
      end else if (s2_count_q[p] >= mask_level2) begin
        new_row[p].mask = 1'b1;
      end else if (s2_count_q[p] <= release_level2) begin
        new_row[p].mask = 1'b0;
      end else begin
        new_row[p].mask = s2_old_mask_q[p];
      end
      if (s2_clear_q) begin
        new_row[p] = '0;
      end
      set2[p]      = write2 && new_row[p].mask && !s2_old_mask_q[p];
      released2[p] = write2 && !new_row[p].mask && s2_old_mask_q[p];
    end
  end

  logic s3_write_q;
  row_t s3_row_q;
  hot_row_t s3_wdata_q;
  logic [N_PHI-1:0] s3_set_q;
  logic [N_PHI-1:0] s3_released_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_write_q    <= 1'b0;
      s3_row_q      <= '0;
      s3_set_q      <= '0;
      s3_released_q <= '0;
    end else begin
      s3_write_q    <= write2;
      s3_set_q      <= set2;
      s3_released_q <= released2;
      if (write2) begin
        s3_row_q <= s2_row_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write2) begin
      s3_wdata_q <= new_row;
    end
  end

  assign mask_set_o = s3_set_q;
  assign mask_released_o = s3_released_q;

  // SOFTWARE READ
  // Reads wait until no row of an event is in the pipeline. The banks are
  // busy on every clock of an event, so this is the gap between events.
  logic monitor_busy;
  logic req_in_range;
  row_t req_row;
  logic [HOT_PHI_ADDR_W-1:0] req_phi;
  logic req_issue;
  logic rd_hit_q;
  logic rd_bank_q;
  logic [HOT_PHI_ADDR_W-1:0] rd_phi_q;
  hot_entry_t read_entry;
  logic [APB_DATA_W-1:0] read_word;

  assign monitor_busy = !init_done || row_valid_i || s1_valid_q || s2_valid_q || s3_write_q;
  assign req_phi = hot_req_i.addr[HOT_PHI_ADDR_W-1:0];
  assign req_row = hot_req_i.addr[HOT_PHI_ADDR_W+:ROW_W];
  assign req_in_range = (hot_req_i.addr[TBL_ADDR_W-1:HOT_PHI_ADDR_W+ROW_W] == '0)
      && (32'(req_row) < N_ROWS) && (32'(req_phi) < N_PHI);

  vy_table_port #(
      .RDATA_REG(1'b1)
  ) u_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (hot_req_i),
      .rsp_o  (hot_rsp_o),
      .free_i (!monitor_busy),
      .issue_o(req_issue),
      .rdata_i(read_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_hit_q  <= 1'b0;
      rd_bank_q <= 1'b0;
      rd_phi_q  <= '0;
    end else if (req_issue) begin
      rd_hit_q  <= req_in_range && !hot_req_i.write;
      rd_bank_q <= req_row[0];
      rd_phi_q  <= req_phi;
    end
  end

  always_comb begin
    read_entry = '0;
    for (int p = 0; p < N_PHI; p++) begin
      if (rd_phi_q == HOT_PHI_ADDR_W'(p)) begin
        read_entry = bank_rdata[rd_bank_q][p];
      end
    end
  end

  assign read_word = rd_hit_q ? APB_DATA_W'(read_entry) : '0;

  // BANKS
  logic [HOT_BANKS-1:0] row_read;
  logic [HOT_BANKS-1:0] write_back;
  logic [HOT_BANKS-1:0] sw_read;

  for (genvar b = 0; b < HOT_BANKS; b++) begin : g_bank
    logic ram_en;
    logic ram_we;
    logic [HOT_BANK_ADDR_W-1:0] ram_addr;
    hot_row_t ram_wdata;
    logic [HOT_ROW_W-1:0] ram_rdata;
    logic [3:0] bank_users;

    assign row_read[b] = row_valid_i && (row_i[0] == 1'(b));
    assign write_back[b] = s3_write_q && (s3_row_q[0] == 1'(b));
    assign sw_read[b] = req_issue && req_in_range && !hot_req_i.write && (req_row[0] == 1'(b));

    always_comb begin
      ram_en    = 1'b0;
      ram_we    = 1'b0;
      ram_addr  = row_i[ROW_W-1:1];
      ram_wdata = s3_wdata_q;
      if (!init_done) begin
        ram_en    = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = sweep_addr;
        ram_wdata = '0;
      end else if (row_read[b]) begin
        ram_en = 1'b1;
      end else if (write_back[b]) begin
        ram_en   = 1'b1;
        ram_we   = 1'b1;
        ram_addr = s3_row_q[ROW_W-1:1];
      end else if (sw_read[b]) begin
        ram_en   = 1'b1;
        ram_addr = req_row[ROW_W-1:1];
      end
    end

    vy_ram_1p #(
        .DEPTH(HOT_BANK_DEPTH),
        .WIDTH(HOT_ROW_W)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (ram_en),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata)
    );

    assign bank_rdata[b] = ram_rdata;
    assign bank_users = {!init_done, row_read[b], write_back[b], sw_read[b]};

    `VY_ASSERT(a_one_access_per_bank, $onehot0(bank_users))
  end

  // ASSERTIONS
  `VY_ASSERT_INIT(a_write_delay_odd, HOT_WRITE_DELAY % 2 == 1)
  `VY_ASSERT_INIT(a_rows_split_evenly, N_ROWS % HOT_BANKS == 0)
  `VY_ASSERT(a_write_back_delay, s3_write_q |-> $past(row_valid_i, HOT_WRITE_DELAY))
  `VY_ASSERT(a_write_back_row, s3_write_q |-> s3_row_q == $past(row_i, HOT_WRITE_DELAY))
  `VY_ASSERT(a_no_row_before_init, row_valid_i |-> init_done)
  `VY_ASSERT(a_no_request_before_init, hot_req_i.req |-> init_done)

  for (genvar p = 0; p < N_PHI; p++) begin : g_check
    // Counts saturate at both ends instead of wrapping.
    `VY_ASSERT(a_count_rises,
               s1_valid_q && !s1_hold_q[p] && s1_fire_q[p] |-> count1[p] >= old_row[p].count)
    `VY_ASSERT(a_count_falls,
               s1_valid_q && !s1_hold_q[p] && !s1_fire_q[p] |-> count1[p] <= old_row[p].count)
    `VY_ASSERT(a_count_held, s1_valid_q && s1_hold_q[p] |-> count1[p] == old_row[p].count)

    // Mask bits move only across the hysteresis levels.
    `VY_ASSERT(a_mask_sets_at_level, set2[p] && !s2_clear_q |-> s2_count_q[p] >= mask_level2)
    `VY_ASSERT(a_mask_releases_at_level,
               released2[p] && !s2_clear_q
               |-> s2_count_q[p] <= release_level2
               && s2_count_q[p] < mask_level2)
    `VY_ASSERT(a_mask_held_by_hold,
               s2_valid_q && s2_hold_q[p] && !s2_clear_q |-> new_row[p].mask == s2_old_mask_q[p])
  end

endmodule
