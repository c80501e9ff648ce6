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

  // Rows own the read port of every word and software writes own the write
  // port, so a write is taken in any clock and lands between two rows. A
  // software read needs the read port and waits for a clock without a row.
  // The read word comes straight from the array in the clock of the
  // acknowledge.
  vy_table_port #(
      .RDATA_REG(1'b0)
  ) u_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (mask_req_i),
      .rsp_o  (mask_rsp_o),
      .free_i (init_done && (mask_req_i.write || !row_valid_i)),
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
  logic [MASK_WORDS-1:0] sw_read;
  logic [MASK_WORDS-1:0] sw_write;

  for (genvar w = 0; w < MASK_WORDS; w++) begin : g_word
    localparam int unsigned LSB = w * MASK_WORD_W;
    localparam int unsigned WIDTH = (N_PHI - LSB < MASK_WORD_W) ? N_PHI - LSB : MASK_WORD_W;

    logic rd_en;
    logic [MASK_ROW_ADDR_W-1:0] rd_addr;
    logic wr_en;
    logic [MASK_ROW_ADDR_W-1:0] wr_addr;
    logic [WIDTH-1:0] wr_data;
    logic [WIDTH-1:0] rd_data;
    logic word_hit;

    assign word_hit = req_issue && req_in_range && (req_word == MASK_WORD_SEL_W'(w));
    assign sw_read[w] = word_hit && !mask_req_i.write;
    assign sw_write[w] = word_hit && mask_req_i.write;

    // Read port
    assign rd_en = row_valid_i || sw_read[w];
    assign rd_addr = row_valid_i ? row_i[MASK_ROW_ADDR_W-1:0] : req_row;

    // Write port
    always_comb begin
      wr_en   = sw_write[w];
      wr_addr = req_row;
      wr_data = mask_req_i.wdata[WIDTH-1:0];
      if (!init_done) begin
        wr_en   = 1'b1;
        wr_addr = sweep_addr;
        wr_data = '0;
      end
    end

    vy_ram_1r1w #(
        .DEPTH(N_ROWS),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_data),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data)
    );

    assign mask_o[LSB+:WIDTH] = rd_data;
    assign word_rdata[w] = MASK_WORD_W'(rd_data);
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
  `VY_ASSERT(a_read_port_one_user, !(row_valid_i && (sw_read != '0)))
  `VY_ASSERT(a_write_after_init, (sw_write != '0) |-> init_done)

`ifdef VY_ASSERTIONS_ON
  // ROW ORDER CHECK
  // A reference copy of the array takes every write at the end of its clock.
  // A row read in the clock of a write to its word must get the old bits, and
  // every row read later the new ones.
  logic [N_ROWS-1:0][N_PHI-1:0] shadow_q;
  logic [N_PHI-1:0] shadow_row_q;
  logic row_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q   <= '0;
      row_read_q <= 1'b0;
    end else begin
      for (int p = 0; p < N_PHI; p++) begin
        if (sw_write[p/MASK_WORD_W]) begin
          shadow_q[req_row][p] <= mask_req_i.wdata[p%MASK_WORD_W];
        end
      end
      row_read_q <= row_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid_i) begin
      shadow_row_q <= shadow_q[row_i];
    end
  end

  `VY_ASSERT(a_rows_see_writes_in_order, row_read_q |-> mask_o == shadow_row_q)
`endif

  `VY_COVER(c_write_with_row, row_valid_i && (sw_write != '0))
  `VY_COVER(c_write_on_row_read,
            row_valid_i && (sw_write != '0) && (req_row == row_i[MASK_ROW_ADDR_W-1:0]))

endmodule
