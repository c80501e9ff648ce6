// Spy buffer: one released event with its lane verdicts and tag.
`include "vy_assert.svh"

module vy_spy
  import vy_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition, no logic does.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Released rows
    input row_ctl_t    row_ctl_i,
    input tower_row_t  row_towers_i,
    input link_stats_t link_stats_i,

    // Register block
    input  logic       arm_i,
    input  logic       match_bcid_i,
    input  bcid_t      bcid_i,
    input  tbl_req_t   spy_req_i,
    output tbl_rsp_t   spy_rsp_o,
    output logic       armed_o,
    output logic       captured_o,
    output event_tag_t captured_tag_o
);

  // WORD ADDRESSES
  localparam int unsigned WORD_W = 32;
  localparam int unsigned ROW_STRIDE_W = 6;  // 64 words per row
  localparam int unsigned ROW_WORDS = N_LANES;
  localparam int unsigned VERDICT_BASE = N_ROWS << ROW_STRIDE_W;  // 4096
  localparam int unsigned VERDICTS_PER_WORD = 10;
  localparam int unsigned VERDICT_WORDS = (N_LANES + VERDICTS_PER_WORD - 1) / VERDICTS_PER_WORD;
  localparam int unsigned TAG_ADDR = VERDICT_BASE + VERDICT_WORDS;  // 4100
  localparam int unsigned SPY_ADDR_W = $clog2(TAG_ADDR + 1);  // 13, as SPY_ADDR
  localparam int unsigned VERDICT_W = 3;
  localparam int unsigned ROW_BITS = $bits(tower_row_t);

  typedef logic [N_LANES-1:0][VERDICT_W-1:0] verdicts_t;

  // INITIAL CLEAR
  // The buffer is cleared after reset so that it reads zero before the first
  // capture. No row can arrive during the clear, because rows are released
  // only after the aligner has locked, at least 405 clocks after reset.
  row_t sweep_addr;
  logic clear_done;

  vy_init_sweep #(
      .DEPTH (N_ROWS),
      .ADDR_W(ROW_W)
  ) u_sweep (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .addr_o(sweep_addr),
      .done_o(clear_done)
  );

  // ARM AND CAPTURE
  logic row_start;
  logic bcid_match;
  logic capture_start;
  logic capture_write;
  logic capture_end;
  logic armed_q;
  logic capturing_q;
  logic captured_q;
  event_tag_t tag_q;
  verdicts_t verdicts_q;

  assign row_start = row_ctl_i.valid && row_ctl_i.first;
  assign bcid_match = !match_bcid_i || (row_ctl_i.tag.bcid == bcid_i);

  // An arming in the clock of row 0 waits for the next event, because the
  // registered flag is tested.
  assign capture_start = row_start && armed_q && !capturing_q && bcid_match;
  assign capture_write = row_ctl_i.valid && (capture_start || capturing_q);
  assign capture_end = capture_write && row_ctl_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q     <= 1'b0;
      capturing_q <= 1'b0;
      captured_q  <= 1'b0;
      tag_q       <= '0;
      verdicts_q  <= '0;
    end else begin
      if (arm_i) begin
        armed_q     <= 1'b1;
        capturing_q <= 1'b0;
        captured_q  <= 1'b0;
      end else if (capture_end) begin
        armed_q     <= 1'b0;
        capturing_q <= 1'b0;
        captured_q  <= 1'b1;
      end else if (capture_start) begin
        capturing_q <= 1'b1;
      end
      if (capture_start) begin
        tag_q      <= row_ctl_i.tag;
        verdicts_q <= link_stats_i.verdict;
      end
    end
  end

  assign armed_o = armed_q;
  assign captured_o = captured_q;
  assign captured_tag_o = tag_q;

  // READ DECODE
  logic [SPY_ADDR_W-1:0] req_addr;
  logic req_in_map;
  row_t req_row;
  logic [ROW_STRIDE_W-1:0] req_word;
  logic req_row_hit;
  logic req_issue;
  logic ram_free;
  logic rd_read_q;
  logic [SPY_ADDR_W-1:0] rd_addr_q;

  assign req_addr = spy_req_i.addr[SPY_ADDR_W-1:0];
  assign req_in_map = spy_req_i.addr[TBL_ADDR_W-1:SPY_ADDR_W] == '0;
  assign req_row = req_addr[ROW_STRIDE_W+:ROW_W];
  assign req_word = req_addr[ROW_STRIDE_W-1:0];
  assign req_row_hit = req_in_map && (32'(req_addr) < VERDICT_BASE) && (32'(req_word) < ROW_WORDS);

  // READ RESPONSE
  logic [ROW_BITS-1:0] ram_rdata;
  logic [  WORD_W-1:0] read_word;
  logic [  WORD_W-1:0] rsp_word;

  // A read takes the RAM in any clock in which no row is stored.
  assign ram_free = clear_done && !capture_write;

  vy_table_port #(
      .RDATA_REG(1'b1)
  ) u_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (spy_req_i),
      .rsp_o  (spy_rsp_o),
      .free_i (ram_free),
      .issue_o(req_issue),
      .rdata_i(rsp_word)
  );

  always_comb begin
    read_word = '0;
    if (32'(rd_addr_q) < VERDICT_BASE) begin
      for (int w = 0; w < ROW_WORDS; w++) begin
        if (rd_addr_q[ROW_STRIDE_W-1:0] == ROW_STRIDE_W'(w)) begin
          read_word = ram_rdata[w*WORD_W+:WORD_W];
        end
      end
    end else if (32'(rd_addr_q) == TAG_ADDR) begin
      read_word = {tag_q.event_num, {(WORD_W - EVNUM_W - BCID_W) {1'b0}}, tag_q.bcid};
    end else begin
      for (int k = 0; k < VERDICT_WORDS; k++) begin
        if (32'(rd_addr_q) == VERDICT_BASE + k) begin
          for (int i = 0; i < VERDICTS_PER_WORD; i++) begin
            if (VERDICTS_PER_WORD * k + i < N_LANES) begin
              read_word[VERDICT_W*i+:VERDICT_W] = verdicts_q[VERDICTS_PER_WORD*k+i];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_read_q <= 1'b0;
      rd_addr_q <= '0;
    end else if (req_issue) begin
      rd_read_q <= !spy_req_i.write && req_in_map;
      rd_addr_q <= req_addr;
    end
  end

  assign rsp_word = rd_read_q ? read_word : '0;

  // BUFFER
  logic ram_en;
  logic ram_we;
  row_t ram_addr;
  tower_row_t ram_wdata;
  logic sw_read;

  assign sw_read = req_issue && req_row_hit && !spy_req_i.write;

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = row_ctl_i.row;
    ram_wdata = row_towers_i;
    if (!clear_done) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = sweep_addr;
      ram_wdata = '0;
    end else if (capture_write) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
    end else if (sw_read) begin
      ram_en   = 1'b1;
      ram_addr = req_row;
    end
  end

  vy_ram_1p #(
      .DEPTH(N_ROWS),
      .WIDTH(ROW_BITS)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ASSERTIONS
  row_t next_row_q;
  logic [2:0] ram_users;

  always_ff @(posedge clk_i) begin
    next_row_q <= row_ctl_i.row + 1'b1;
  end

  assign ram_users = {!clear_done, capture_write, sw_read};

  `VY_ASSERT_INIT(a_map_below_table_bits, SPY_ADDR_W < TBL_ADDR_W)
  `VY_ASSERT_INIT(a_rows_fill_stride, ROW_WORDS <= (1 << ROW_STRIDE_W))
  `VY_ASSERT(a_one_ram_access, $onehot0(ram_users))
  `VY_ASSERT(a_no_row_during_clear, row_ctl_i.valid |-> clear_done)
  `VY_ASSERT(a_stats_with_row_0, link_stats_i.valid == row_start)
  `VY_ASSERT(a_capture_in_order,
             capturing_q && row_ctl_i.valid |-> !row_ctl_i.first && row_ctl_i.row == next_row_q)
  `VY_ASSERT(a_capture_ends_at_last_row, capture_end |-> row_ctl_i.row == row_t'(N_ROWS - 1))
  `VY_ASSERT(a_captured_after_last_row, $rose(captured_o) |-> $past(capture_end)
                                        && !armed_o && !capturing_q)
  `VY_ASSERT(a_armed_until_captured, $fell(armed_o) |-> $past(capture_end))
  `VY_ASSERT(a_capture_while_armed, capturing_q |-> armed_q && !captured_q)

endmodule
