// Netlist harness that starts from unknown state and checks the control outputs after reset.
`timescale 1ns / 1ps

module vy_tb_xstart;
  import vy_pkg::*;
  import vy_reg_pkg::*;

  localparam time PERIOD = 2.772ns;
  localparam int unsigned RESET_CLKS = 8;
  localparam int unsigned CHECK_CLKS = 600;
  localparam int unsigned RUN_AT = 300;  // clock after release of the RUN write
  localparam int unsigned APB_WAIT_MAX = 100;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  logic [N_LANES-1:0]       lane_tvalid;
  logic [N_LANES-1:0]       lane_tready;
  logic [N_LANES-1:0][31:0] lane_tdata;
  logic [N_LANES-1:0]       lane_tlast;
  logic                     jet_tvalid;
  logic                     jet_tready;
  logic [REC_W-1:0]         jet_tdata;
  logic                     jet_tlast;
  logic                     dec_valid;
  logic                     dec_accept;
  bcid_t                    dec_bcid;
  logic [N_ITEMS-1:0]       dec_items;
  logic                     daq_busy;
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic [15:0]              paddr;
  logic [31:0]              pwdata;
  logic [3:0]               pstrb;
  logic [2:0]               pprot;
  logic                     pready;
  logic [31:0]              prdata;
  logic                     pslverr;

  always #(PERIOD / 2) clk_i = ~clk_i;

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
      .dec_valid_o  (dec_valid),
      .dec_accept_o (dec_accept),
      .dec_bcid_o   (dec_bcid),
      .dec_items_o  (dec_items),
      .daq_busy_i   (daq_busy),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .pready_o     (pready),
      .prdata_o     (prdata),
      .pslverr_o    (pslverr)
  );

  // CONTROL OUTPUTS
  logic [N_LANES+6:0] control;
  assign control = {lane_tready, jet_tvalid, jet_tlast, dec_valid, dec_accept, pready, pslverr};

  int unsigned clocks_checked = 0;
  int unsigned unknown_clocks = 0;
  int unsigned released_at = 0;
  int unsigned clock_count = 0;
  logic        released = 1'b0;

  always @(posedge clk_i) clock_count <= clock_count + 1;

  // Outputs are sampled at each falling edge, half a clock after the rising
  // edge that set them.
  always @(negedge clk_i) begin
    if (released && clocks_checked < CHECK_CLKS) begin
      clocks_checked <= clocks_checked + 1;
      if ($isunknown(control)) begin
        unknown_clocks <= unknown_clocks + 1;
        if (unknown_clocks < 20) begin
          $error("clock %0d after release: unknown control output (tready %b, jet tvalid %b tlast %b, decision %b accept %b, pready %b pslverr %b)",
                 clocks_checked, lane_tready, jet_tvalid, jet_tlast, dec_valid, dec_accept, pready,
                 pslverr);
        end
      end
    end
  end

  // START-STATE PROBES
  // A flop that is never clocked and a macro read at an address never
  // written, from the same models as the netlist, must read unknown;
  // otherwise the simulator did not start from X.
  logic         probe_flop_qn;
  logic [255:0] probe_ram_word;
  logic         probe_unknown = 1'b0;

  DFFHQNx1_ASAP7_75t_R u_probe_flop (
      .QN (probe_flop_qn),
      .D  (1'b0),
      .CLK(1'b0)
  );

  fakeram7_64x256 u_probe_ram (
      .rd_out (probe_ram_word),
      .addr_in(6'd0),
      .we_in  (1'b0),
      .wd_in  ('0),
      .clk    (clk_i),
      .ce_in  (1'b1)
  );

  always @(negedge clk_i) begin
    if (released && clocks_checked == 1) begin
      probe_unknown <= $isunknown(probe_flop_qn) && $isunknown(probe_ram_word);
    end
  end

  // APB ACCESSES
  task automatic apb_access(input logic write, input logic [15:0] addr, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error);
    int unsigned waited;
    @(posedge clk_i);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= 4'hF;
    @(posedge clk_i);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (pready !== 1'b1 && waited < APB_WAIT_MAX);
    if (pready !== 1'b1) $error("APB access to %h not answered in %0d clocks", addr, APB_WAIT_MAX);
    read_data = prdata;
    error = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  logic [31:0] status;
  logic        error;
  logic [31:0] unused_data;
  logic        init_seen = 1'b0;

  initial begin
    lane_tvalid = '0;
    lane_tdata  = '0;
    lane_tlast  = '0;
    jet_tready  = 1'b1;
    daq_busy    = 1'b0;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    pstrb       = '0;
    pprot       = '0;

    repeat (RESET_CLKS) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni <= 1'b1;
    released_at = clock_count;
    #1ps released = 1'b1;

    // STATUS from the first clock, then polled until INIT_DONE
    while (clock_count - released_at < RUN_AT) begin
      apb_access(1'b0, REG_STATUS, '0, status, error);
      if ($isunknown(status) || error !== 1'b0) begin
        $error("STATUS read %h, pslverr %b, at clock %0d after release", status, error,
               clock_count - released_at);
      end
      if (status[STATUS_INIT_DONE] === 1'b1) init_seen = 1'b1;
      repeat (20) @(posedge clk_i);
    end

    // RUN with the lanes idle, so the lock search runs for the rest of the check
    apb_access(1'b1, REG_CONTROL, 32'h1 << CONTROL_RUN, unused_data, error);
    if (error !== 1'b0) $error("CONTROL write answered pslverr %b", error);
  end

  // VERDICT
  initial begin
    wait (clocks_checked == CHECK_CLKS);
    if (!init_seen) $error("INIT_DONE not read as set within %0d clocks of release", RUN_AT);
    $display("X-START: %0d clocks checked after release, %0d with an unknown control output",
             clocks_checked, unknown_clocks);
    if (!probe_unknown) $error("a spare flop or macro of the cell models started known, so the run is no X start");
    if (unknown_clocks == 0 && init_seen && probe_unknown) $display("X-START PASS");
    $finish;
  end

endmodule
