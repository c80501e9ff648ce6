// Isolation threshold tables of both kinds in flops, with the table port.
`include "vy_assert.svh"

module vy_cluster_iso_table
  import vy_pkg::*;
  import vy_cluster_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Row read, one eta bin of each table
    input  logic                        row_read_i,
    input  logic      [CALIB_BIN_W-1:0] row_bin_i,
    output iso_line_t                   eg_line_o,
    output iso_line_t                   tau_line_o,

    // Data bits above the threshold are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  tbl_req_t iso_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output tbl_rsp_t iso_rsp_o
);

  localparam int unsigned KINDS = 2;
  localparam int unsigned KIND_EG = 0;
  localparam int unsigned KIND_TAU = 1;
  localparam int unsigned ENTRY_ADDR_W = 1 + CALIB_BIN_W + ISO_ET_BIN_W;  // kind, eta bin, ET bin

  typedef logic [CALIB_BIN_W-1:0] eta_bin_t;
  typedef logic [ISO_ET_BIN_W-1:0] et_bin_t;

  // TABLE PORT
  logic req_in_range;
  logic req_kind;
  eta_bin_t req_eta_bin;
  et_bin_t req_et_bin;
  logic accept;
  logic table_write;
  tbl_rsp_t rsp_d;
  tbl_rsp_t rsp_q;
  iso_table_t [KINDS-1:0] table_q;

  assign req_in_range = (iso_req_i.addr[TBL_ADDR_W-1:ENTRY_ADDR_W] == '0);
  assign req_kind = iso_req_i.addr[ENTRY_ADDR_W-1];
  assign req_eta_bin = iso_req_i.addr[ISO_ET_BIN_W+:CALIB_BIN_W];
  assign req_et_bin = iso_req_i.addr[ISO_ET_BIN_W-1:0];

  // Every request is served in the clock it is first seen. The clock of the
  // ack is skipped, because the request is still up then.
  assign accept = iso_req_i.req && !rsp_q.ack;
  assign table_write = accept && iso_req_i.write && req_in_range;

  always_comb begin
    rsp_d = '0;
    rsp_d.ack = accept;
    if (accept && !iso_req_i.write && req_in_range) begin
      rsp_d.rdata = 32'(table_q[req_kind][req_eta_bin][req_et_bin]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  assign iso_rsp_o = rsp_q;

  // TABLES
  // A write lands at the end of its clock, and each row reads its line in
  // one clock, so every slot of a row sees one table state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '1;
    end else if (table_write) begin
      table_q[req_kind][req_eta_bin][req_et_bin] <= iso_req_i.wdata[ISO_THR_W-1:0];
    end
  end

  // ROW READ
  iso_line_t eg_line_q;
  iso_line_t tau_line_q;

  always_ff @(posedge clk_i) begin
    if (row_read_i) begin
      eg_line_q  <= table_q[KIND_EG][row_bin_i];
      tau_line_q <= table_q[KIND_TAU][row_bin_i];
    end
  end

  assign eg_line_o  = eg_line_q;
  assign tau_line_o = tau_line_q;

  // ASSERTIONS
  `VY_ASSERT_HANDSHAKE(a_iso_req_held, iso_req_i.req, iso_rsp_o.ack, iso_req_i)
  `VY_ASSERT(a_iso_ack_pulse, iso_rsp_o.ack |=> !iso_rsp_o.ack)
  `VY_ASSERT(a_iso_ack_on_req, iso_rsp_o.ack |-> iso_req_i.req)
  `VY_ASSERT(a_iso_rdata_on_ack, !iso_rsp_o.ack |-> (iso_rsp_o.rdata == '0))
  `VY_ASSERT_KNOWN(a_iso_req_known, iso_req_i.req)
  `VY_ASSERT_INIT(a_entry_addr_fits, ENTRY_ADDR_W <= TBL_ADDR_W)

endmodule
