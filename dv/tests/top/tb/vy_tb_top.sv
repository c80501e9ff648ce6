// Top-level harness that gives every lane its own stream signals.
`include "vy_assert.svh"

module vy_tb_top
  import vy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lanes, packed, used when lane_split_i is low
    input  logic                     lane_split_i,
    input  logic [N_LANES-1:0]       bus_tvalid_i,
    input  logic [N_LANES-1:0][31:0] bus_tdata_i,
    input  logic [N_LANES-1:0]       bus_tlast_i,
    output logic [N_LANES-1:0]       bus_tready_o,

    // Jet record stream
    output logic             jet_tvalid,
    input  logic             jet_tready,
    output logic [REC_W-1:0] jet_tdata,
    output logic             jet_tlast,

    // Decision
    output logic                dec_valid_o,
    output logic                dec_accept_o,
    output bcid_t               dec_bcid_o,
    output logic  [N_ITEMS-1:0] dec_items_o,
    input  logic                daq_busy_i,

    // APB4
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [15:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic        apb_pready,
    output logic [31:0] apb_prdata,
    output logic        apb_pslverr
);

  logic [N_LANES-1:0]       lane_tvalid;
  logic [N_LANES-1:0]       lane_tready;
  logic [N_LANES-1:0][31:0] lane_tdata;
  logic [N_LANES-1:0]       lane_tlast;

  // PER-LANE STREAMS
  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    logic        s_tvalid;
    logic        s_tready;
    logic [31:0] s_tdata;
    logic        s_tlast;

    assign lane_tvalid[l] = lane_split_i ? s_tvalid : bus_tvalid_i[l];
    assign lane_tdata[l]  = lane_split_i ? s_tdata : bus_tdata_i[l];
    assign lane_tlast[l]  = lane_split_i ? s_tlast : bus_tlast_i[l];
    assign s_tready       = lane_tready[l];
  end

  assign bus_tready_o = lane_tready;

  vy_l1t_top u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lane_tvalid_i(lane_tvalid),
      .lane_tready_o(lane_tready),
      .lane_tdata_i (lane_tdata),
      .lane_tlast_i (lane_tlast),
      .jet_tvalid_o (jet_tvalid),
      .jet_tready_i (jet_tready),
      .jet_tdata_o  (jet_tdata),
      .jet_tlast_o  (jet_tlast),
      .dec_valid_o  (dec_valid_o),
      .dec_accept_o (dec_accept_o),
      .dec_bcid_o   (dec_bcid_o),
      .dec_items_o  (dec_items_o),
      .daq_busy_i   (daq_busy_i),
      .psel_i       (apb_psel),
      .penable_i    (apb_penable),
      .pwrite_i     (apb_pwrite),
      .paddr_i      (apb_paddr),
      .pwdata_i     (apb_pwdata),
      .pstrb_i      (apb_pstrb),
      .pprot_i      (apb_pprot),
      .pready_o     (apb_pready),
      .prdata_o     (apb_prdata),
      .pslverr_o    (apb_pslverr)
  );

  // PORT RULES
  logic [    1:0] ready_wait_q;  // clocks of the reset synchronizer after release
  logic           record_stalled;
  logic [REC_W:0] record_payload;
  logic           outputs_quiet;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_wait_q <= '0;
    end else if (ready_wait_q != 2'd3) begin
      ready_wait_q <= ready_wait_q + 2'd1;
    end
  end

  assign record_stalled = jet_tvalid && !jet_tready;
  assign record_payload = {jet_tlast, jet_tdata};
  assign outputs_quiet  = !jet_tvalid && !dec_valid_o && !apb_pready && (lane_tready == '0);

  `VY_ASSERT(a_lanes_always_ready, ready_wait_q == 2'd3 |-> lane_tready == '1)
  `VY_ASSERT(a_record_held, record_stalled |=> jet_tvalid && $stable(record_payload))
  `VY_ASSERT(a_decision_pulse, dec_valid_o |=> !dec_valid_o)
  `VY_ASSERT(a_no_output_in_reset, !rst_ni |-> outputs_quiet, clk_i, 1'b1)

endmodule
