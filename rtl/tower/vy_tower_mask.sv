// Manual tower mask array and its table port.
`include "vy_assert.svh"

module vy_tower_mask
  import vy_pkg::*;
  import vy_tower_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition, no logic does.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Row read, mask valid one clock after the row
    input  logic             row_valid_i,
    input  row_t             row_i,
    output logic [N_PHI-1:0] mask_o,

    // Table port
    input  tbl_req_t mask_req_i,
    output tbl_rsp_t mask_rsp_o,

    output logic init_done_o
);

  // INITIAL CLEAR
  logic [MASK_ROW_ADDR_W-1:0] sweep_addr;
  logic init_done;

  vy_init_sweep #(
      .DEPTH (N_ROWS),
      .ADDR_W(MASK_ROW_ADDR_W)
  ) u_sweep (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .addr_o(sweep_addr),
      .done_o(init_done)
  );

  assign init_done_o = init_done;

  // REQUEST DECODE
  logic [MASK_ROW_ADDR_W-1:0] req_row;
  logic [MASK_WORD_SEL_W-1:0] req_word;
  logic req_in_range;
  logic req_issue;
  logic rsp_read_q;
  logic [MASK_WORD_SEL_W-1:0] rsp_word_q;
  logic [APB_DATA_W-1:0] read_word;

  assign req_row = mask_req_i.addr[MASK_WORD_SEL_W+:MASK_ROW_ADDR_W];
  assign req_word = mask_req_i.addr[MASK_WORD_SEL_W-1:0];
  assign req_in_range = (mask_req_i.addr[TBL_ADDR_W-1:MASK_WORD_SEL_W+MASK_ROW_ADDR_W] == '0)
      && (32'(req_row) < N_ROWS) && (32'(req_word) < MASK_WORDS);

  // Software takes the port only on clocks without a row read. Rows of one
  // event come back to back, so this is the gap between events. The read
  // word comes straight from the array in the clock of the acknowledge.
  vy_table_port #(
      .RDATA_REG(1'b0)
  ) u_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (mask_req_i),
      .rsp_o  (mask_rsp_o),
      .free_i (init_done && !row_valid_i),
      .issue_o(req_issue),
      .rdata_i(read_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_read_q <= 1'b0;
      rsp_word_q <= '0;
    end else if (req_issue) begin
      rsp_read_q <= !mask_req_i.write && req_in_range;
      rsp_word_q <= req_word;
    end
  end

  // MASK WORDS
  logic [MASK_WORDS-1:0][MASK_WORD_W-1:0] word_rdata;

  for (genvar w = 0; w < MASK_WORDS; w++) begin : g_word
    localparam int unsigned LSB = w * MASK_WORD_W;
    localparam int unsigned WIDTH = (N_PHI - LSB < MASK_WORD_W) ? N_PHI - LSB : MASK_WORD_W;

    logic ram_en;
    logic ram_we;
    logic [MASK_ROW_ADDR_W-1:0] ram_addr;
    logic [WIDTH-1:0] ram_wdata;
    logic [WIDTH-1:0] ram_rdata;
    logic sw_access;

    assign sw_access = req_issue && req_in_range && (req_word == MASK_WORD_SEL_W'(w));

    always_comb begin
      ram_en    = 1'b0;
      ram_we    = 1'b0;
      ram_addr  = row_i;
      ram_wdata = '0;
      if (!init_done) begin
        ram_en   = 1'b1;
        ram_we   = 1'b1;
        ram_addr = sweep_addr;
      end else if (row_valid_i) begin
        ram_en = 1'b1;
      end else if (sw_access) begin
        ram_en    = 1'b1;
        ram_we    = mask_req_i.write;
        ram_addr  = req_row;
        ram_wdata = mask_req_i.wdata[WIDTH-1:0];
      end
    end

    vy_ram_1p #(
        .DEPTH(N_ROWS),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (ram_en),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata)
    );

    assign mask_o[LSB+:WIDTH] = ram_rdata;
    assign word_rdata[w] = MASK_WORD_W'(ram_rdata);
  end

  // READ WORD
  always_comb begin
    read_word = '0;
    for (int w = 0; w < MASK_WORDS; w++) begin
      if (rsp_read_q && (rsp_word_q == MASK_WORD_SEL_W'(w))) begin
        read_word = word_rdata[w];
      end
    end
  end

  // ASSERTIONS
  `VY_ASSERT_INIT(a_words_cover_row, MASK_WORDS <= (1 << MASK_WORD_SEL_W))
  `VY_ASSERT(a_no_request_before_init, mask_req_i.req |-> init_done)
  `VY_ASSERT(a_no_row_before_init, row_valid_i |-> init_done)

endmodule
