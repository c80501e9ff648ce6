// One-port RAM wrapper: flops up to 4,096 bits, PDK macros above.
`include "vy_assert.svh"

module vy_ram_1p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter bit FORCE_MACRO = 1'b0,  // macros even at 4,096 bits or less
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef VY_ASAP7_MACROS
  localparam bit USE_MACRO = FORCE_MACRO || (DEPTH * WIDTH > 4096);
`else
  // The flop build ignores the macro choice.
  localparam bit USE_MACRO = FORCE_MACRO && 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    // Tile the array on 256-bit wide macros. Depths up to 64 use the 64-word
    // macro, deeper arrays the 256-word one.
    localparam int unsigned MACRO_W = 256;
    localparam int unsigned SMALL_DEPTH = 64;
    localparam int unsigned LARGE_DEPTH = 256;
    localparam int unsigned SMALL_ADDR_W = $clog2(SMALL_DEPTH);
    localparam int unsigned LARGE_ADDR_W = $clog2(LARGE_DEPTH);
    localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int unsigned PAD_W = COLS * MACRO_W;

    logic [PAD_W-1:0] wdata_pad;
    // Columns past WIDTH are padding and never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_W-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata_pad = PAD_W'(wdata_i);

    for (genvar col = 0; col < COLS; col++) begin : g_col
      if (DEPTH <= SMALL_DEPTH) begin : g_64
        fakeram7_64x256 u_macro (
            .rd_out (rdata_pad[col*MACRO_W+:MACRO_W]),
            .addr_in(SMALL_ADDR_W'(addr_i)),
            .we_in  (we_i),
            .wd_in  (wdata_pad[col*MACRO_W+:MACRO_W]),
            .clk    (clk_i),
            .ce_in  (en_i)
        );
      end else begin : g_256
        fakeram7_256x256 u_macro (
            .rd_out (rdata_pad[col*MACRO_W+:MACRO_W]),
            .addr_in(LARGE_ADDR_W'(addr_i)),
            .we_in  (we_i),
            .wd_in  (wdata_pad[col*MACRO_W+:MACRO_W]),
            .clk    (clk_i),
            .ce_in  (en_i)
        );
      end
    end

    assign rdata_o = rdata_pad[WIDTH-1:0];

    `VY_ASSERT_INIT(a_macro_depth, DEPTH <= LARGE_DEPTH)

  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // Storage has no reset, like the macros it stands for.
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else if (32'(addr_i) < DEPTH) begin
          rdata_q <= mem_q[addr_i];
        end else begin
          rdata_q <= '0;
        end
      end
    end

    assign rdata_o = rdata_q;
  end

  `VY_ASSERT(a_addr_in_range, en_i |-> (32'(addr_i) < DEPTH))
  `VY_ASSERT_KNOWN(a_ctrl_known, {en_i, we_i})

endmodule
