// Jet calibration through the eta and ET binned LUT held in SRAM.
`include "vy_assert.svh"

module vy_jet_calib
  import vy_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input calib_settings_t [1:0] settings_i,

    input row_ctl_t  row_ctl_i,
    input cand_row_t cands_i,

    output row_ctl_t  row_ctl_o,
    output cjet_row_t jets_o,

    // Address bits above the LUT and data bits above a field are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  tbl_req_t lut_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output tbl_rsp_t lut_rsp_o,
    output logic     init_done_o
);

  localparam int unsigned ETA_BIN_W = $clog2(N_ETA_BINS);
  localparam int unsigned ET_BIN_W = $clog2(N_ET_BINS);
  localparam int unsigned WORD_W = $bits(calib_word_t);
  localparam int unsigned LUT_ADDR_W = ETA_BIN_W + ET_BIN_W + 1;
  localparam int unsigned CALIB_SHIFT = 10;  // multiplier 1,024 is 1.0
  localparam int unsigned SUM_W = RAW_ET_W + CALIB_MULT_W + 2;
  localparam int unsigned TERMS = CALIB_MULT_W + 1;  // partial products and the offset
  localparam int unsigned LOW_W = CALIB_SHIFT + 8;  // bits resolved in the carry-save stage
  localparam int unsigned HIGH_W = SUM_W - LOW_W;
  localparam int unsigned CAL_W = SUM_W - CALIB_SHIFT;
  localparam logic [CALIB_MULT_W-1:0] MULT_ONE = CALIB_MULT_W'(1) << CALIB_SHIFT;

  typedef logic [ETA_BIN_W-1:0] eta_bin_t;
  typedef logic [ET_BIN_W-1:0] et_bin_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [CAL_W-1:0] cal_t;
  typedef logic [LOW_W:0] low_t;
  typedef logic [HIGH_W-1:0] high_t;

  typedef enum logic [1:0] {
    ACC_IDLE,
    ACC_READ,
    ACC_MERGE,
    ACC_ACK
  } acc_state_e;

  // Pseudo-logarithmic ET bin, two per octave from 8 up
  function automatic et_bin_t et_bin(input raw_et_t raw);
    et_bin_t bin;
    bin = et_bin_t'(raw[2:1]);
    for (int m = 3; m < RAW_ET_W; m++) begin
      if (raw[m]) begin
        bin = et_bin_t'(2 * (m - 3) + 4) + et_bin_t'(raw[m-1]);
      end
    end
    return bin;
  endfunction

  function automatic calib_word_t identity_word();
    calib_word_t word;
    for (int b = 0; b < N_ET_BINS; b++) begin
      word[b].mult   = MULT_ONE;
      word[b].offset = '0;
    end
    return word;
  endfunction

  // RAM PORT
  logic ram_rd;
  logic ram_wr;
  eta_bin_t ram_addr;
  calib_word_t ram_wdata;
  calib_word_t ram_rdata;

  logic row_rd;
  logic row_has_jet;
  eta_bin_t row_bin;
  logic init_wr;
  logic acc_rd;
  logic acc_wr;
  logic init_done_q;
  eta_bin_t init_addr_q;
  calib_word_t merged_word;

  always_comb begin
    row_has_jet = 1'b0;
    for (int s = 0; s < N_SLOTS; s++) begin
      row_has_jet = row_has_jet || cands_i[s].valid;
    end
  end

  assign row_rd  = row_ctl_i.valid && row_has_jet;
  assign row_bin = settings_i[row_ctl_i.tag.bank].calib_bin[row_ctl_i.row];

  // A row with a candidate always wins the port. A row without one needs no
  // word, so initialization and software accesses take its clock as they take
  // the gap between events, and a write can land between two rows. The entries
  // such a row picks up are never used, because all its slots are empty.
  assign init_wr = !init_done_q && !row_rd;
  assign ram_rd  = row_rd || acc_rd;
  assign ram_wr  = init_wr || acc_wr;

  always_comb begin
    if (row_rd) begin
      ram_addr = row_bin;
    end else if (init_wr) begin
      ram_addr = init_addr_q;
    end else begin
      ram_addr = lut_req_i.addr[LUT_ADDR_W-1-:ETA_BIN_W];
    end
  end

  assign ram_wdata = init_wr ? identity_word() : merged_word;

  vy_ram_1p #(
      .DEPTH(N_ETA_BINS),
      .WIDTH(WORD_W)
  ) u_lut_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_rd || ram_wr),
      .we_i   (ram_wr),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // INITIALIZATION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_addr_q <= '0;
      init_done_q <= 1'b0;
    end else if (init_wr) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == eta_bin_t'(N_ETA_BINS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // SOFTWARE ACCESS
  acc_state_e acc_state_q;
  acc_state_e acc_state_d;
  tbl_rsp_t rsp_q;
  tbl_rsp_t rsp_d;
  logic req_in_range;
  et_bin_t req_et_bin;
  logic req_offset;
  calib_entry_t req_entry;

  assign req_in_range = (lut_req_i.addr[TBL_ADDR_W-1:LUT_ADDR_W] == '0);
  assign req_et_bin = lut_req_i.addr[ET_BIN_W:1];
  assign req_offset = lut_req_i.addr[0];
  assign req_entry = ram_rdata[req_et_bin];

  always_comb begin
    merged_word = ram_rdata;
    if (req_offset) begin
      merged_word[req_et_bin].offset = lut_req_i.wdata[CALIB_OFFSET_W-1:0];
    end else begin
      merged_word[req_et_bin].mult = lut_req_i.wdata[CALIB_MULT_W-1:0];
    end
  end

  // A write reads the whole word and writes it back on the next clock. If a
  // row takes that clock the read data is lost, so the access reads again.
  always_comb begin
    acc_state_d = acc_state_q;
    acc_rd = 1'b0;
    acc_wr = 1'b0;
    rsp_d = '0;
    unique case (acc_state_q)
      ACC_IDLE: begin
        if (lut_req_i.req && init_done_q) begin
          if (req_in_range) begin
            acc_state_d = ACC_READ;
          end else begin
            rsp_d.ack   = 1'b1;
            acc_state_d = ACC_ACK;
          end
        end
      end
      ACC_READ: begin
        if (!row_rd) begin
          acc_rd = 1'b1;
          acc_state_d = ACC_MERGE;
        end
      end
      ACC_MERGE: begin
        if (!lut_req_i.write) begin
          rsp_d.ack   = 1'b1;
          rsp_d.rdata = req_offset ? 32'(req_entry.offset) : 32'(req_entry.mult);
          acc_state_d = ACC_ACK;
        end else if (!row_rd) begin
          acc_wr = 1'b1;
          rsp_d.ack = 1'b1;
          acc_state_d = ACC_ACK;
        end else begin
          acc_state_d = ACC_READ;
        end
      end
      ACC_ACK: begin
        acc_state_d = ACC_IDLE;
      end
      default: begin
        acc_state_d = ACC_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_state_q <= ACC_IDLE;
      rsp_q <= '0;
    end else begin
      acc_state_q <= acc_state_d;
      rsp_q <= rsp_d;
    end
  end

  assign lut_rsp_o = rsp_q;

  // ROW PIPE
  // The row control, the slot valid bits and the fields that bypass the
  // product move down one stage a clock beside the data.
  localparam int unsigned SLOT_STAGES = LAT_CALIB - 1;

  logic [N_SLOTS-1:0] cand_valid;
  logic [N_SLOTS-1:0] cand_sat;
  phi_t [N_SLOTS-1:0] cand_phi;
  row_ctl_t [LAT_CALIB:1] ctl_q;
  logic [SLOT_STAGES:1][N_SLOTS-1:0] slot_valid_q;
  logic [SLOT_STAGES:1][N_SLOTS-1:0] sat_q;
  phi_t [SLOT_STAGES:1][N_SLOTS-1:0] phi_q;

  always_comb begin
    for (int s = 0; s < N_SLOTS; s++) begin
      cand_valid[s] = cands_i[s].valid;
      cand_sat[s]   = cands_i[s].sat;
      cand_phi[s]   = cands_i[s].phi;
    end
  end

  vy_delay #(
      .WIDTH($bits(row_ctl_t)),
      .DEPTH(LAT_CALIB)
  ) u_ctl_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(row_ctl_i),
      .taps_o(ctl_q)
  );

  vy_delay #(
      .WIDTH(N_SLOTS),
      .DEPTH(SLOT_STAGES)
  ) u_slot_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(cand_valid),
      .taps_o(slot_valid_q)
  );

  always_ff @(posedge clk_i) begin
    sat_q <= {sat_q[SLOT_STAGES-1:1], cand_sat};
    phi_q <= {phi_q[SLOT_STAGES-1:1], cand_phi};
  end

  // ET BIN AND LUT READ
  raw_et_t [N_SLOTS-1:0] et1_q;
  et_bin_t [N_SLOTS-1:0] et_bin1_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < N_SLOTS; s++) begin
      et1_q[s] <= cands_i[s].et;
      et_bin1_q[s] <= et_bin(cands_i[s].et);
    end
  end

  // ENTRY SELECT
  raw_et_t [N_SLOTS-1:0] et2_q;
  calib_entry_t [N_SLOTS-1:0] entry2_q;

  always_ff @(posedge clk_i) begin
    et2_q <= et1_q;
    for (int s = 0; s < N_SLOTS; s++) begin
      entry2_q[s] <= ram_rdata[et_bin1_q[s]];
    end
  end

  // PARTIAL PRODUCTS AND OFFSET IN CARRY-SAVE FORM
  // The 18 partial products and the offset, at weight 1,024, are reduced to
  // a sum and a carry row without carry propagation. The low 18 bits of the
  // rows are added here, and the add of the upper rows waits for the next
  // stage. Two 17x9 products with their own adders in one stage left too
  // little slack.
  high_t [N_SLOTS-1:0] sum3_q;
  high_t [N_SLOTS-1:0] carry3_q;
  logic [N_SLOTS-1:0] low_carry3_q;
  logic [N_SLOTS-1:0][LOW_W-CALIB_SHIFT-1:0] low3_q;  // bits of the floor below the rows

  for (genvar s = 0; s < N_SLOTS; s++) begin : g_product
    sum_t [TERMS-1:0] term;
    sum_t row_sum;
    sum_t row_carry;
    low_t low;

    always_comb begin
      for (int i = 0; i < CALIB_MULT_W; i++) begin
        term[i] = entry2_q[s].mult[i] ? sum_t'(et2_q[s]) << i : '0;
      end
      term[CALIB_MULT_W] = sum_t'($signed(entry2_q[s].offset)) << CALIB_SHIFT;
    end

    vy_csa_tree #(
        .ROWS (TERMS),
        .WIDTH(SUM_W)
    ) u_tree (
        .rows_i (term),
        .sum_o  (row_sum),
        .carry_o(row_carry)
    );

    assign low = low_t'(row_sum[LOW_W-1:0]) + low_t'(row_carry[LOW_W-1:0]);

    always_ff @(posedge clk_i) begin
      sum3_q[s]       <= row_sum[SUM_W-1:LOW_W];
      carry3_q[s]     <= row_carry[SUM_W-1:LOW_W];
      low_carry3_q[s] <= low[LOW_W];
      low3_q[s]       <= low[LOW_W-1:CALIB_SHIFT];
    end
  end

  // FINAL ADD, FLOOR, CLAMP AND BYPASS
  // The offset enters at weight 1,024 before the shift, which gives the same
  // floor as adding it after the shift and saves one carry chain. The true
  // value lies between -2^25 and 2^35, so the rows added modulo 2^37 give it
  // exactly.
  cjet_row_t jets_d;

  always_comb begin
    for (int s = 0; s < N_SLOTS; s++) begin
      high_t high;
      cal_t  cal;
      high = sum3_q[s] + carry3_q[s] + high_t'(low_carry3_q[s]);
      cal = {high, low3_q[s]};
      jets_d[s] = '0;
      if (slot_valid_q[SLOT_STAGES][s]) begin
        jets_d[s].valid = 1'b1;
        jets_d[s].phi   = phi_q[SLOT_STAGES][s];
        if (sat_q[SLOT_STAGES][s]) begin
          jets_d[s].sat = 1'b1;
          jets_d[s].et  = JET_ET_FULL;
        end else if (cal[CAL_W-1]) begin
          jets_d[s].et = '0;
        end else if (cal[CAL_W-2:JET_ET_W] != '0) begin
          jets_d[s].sat = 1'b1;
          jets_d[s].et  = JET_ET_FULL;
        end else begin
          jets_d[s].et = cal[JET_ET_W-1:0];
        end
      end
    end
  end

  cjet_row_t jets4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jets4_q <= '0;
    end else begin
      jets4_q <= jets_d;
    end
  end

  assign row_ctl_o = ctl_q[LAT_CALIB];
  assign jets_o = jets4_q;

  // ASSERTIONS
  `VY_ASSERT(a_ram_one_op, !(ram_rd && ram_wr))
  `VY_ASSERT(a_row_latency_fwd, row_ctl_i.valid |-> ##LAT_CALIB row_ctl_o == $past(row_ctl_i,
                                                                                   LAT_CALIB))
  `VY_ASSERT(a_row_latency_back, row_ctl_o.valid |-> $past(row_ctl_i.valid, LAT_CALIB))
  `VY_ASSERT_KNOWN(a_row_valid_known, row_ctl_i.valid)
  `VY_ASSERT_HANDSHAKE(a_lut_req_held, lut_req_i.req, lut_rsp_o.ack, lut_req_i)
  `VY_ASSERT(a_lut_ack_pulse, lut_rsp_o.ack |=> !lut_rsp_o.ack)
  `VY_ASSERT(a_lut_ack_after_init, lut_rsp_o.ack |-> init_done_o)
  `VY_ASSERT(a_lut_ack_on_req, lut_rsp_o.ack |-> lut_req_i.req)
  `VY_ASSERT(a_init_done_holds, init_done_o |=> init_done_o)

  for (genvar s = 0; s < N_SLOTS; s++) begin : g_slot_check
    `VY_ASSERT(a_empty_zero, row_ctl_o.valid && !jets_o[s].valid |-> jets_o[s] == '0)
    `VY_ASSERT(a_sat_full, row_ctl_o.valid && jets_o[s].sat |-> jets_o[s].et == JET_ET_FULL)
  end

`ifdef VY_ASSERTIONS_ON
  for (genvar s = 0; s < N_SLOTS; s++) begin : g_product_check
    sum_t offset;
    sum_t exact;
    cal_t rows;

    assign offset = sum_t'($signed(entry2_q[s].offset));
    assign exact  = sum_t'(et2_q[s]) * sum_t'(entry2_q[s].mult) + (offset << CALIB_SHIFT);
    assign rows   = {sum3_q[s] + carry3_q[s] + high_t'(low_carry3_q[s]), low3_q[s]};

    // The exact result is held in a checker register rather than taken with
    // $past, which Verilator samples wrongly for this expression.
    cal_t exact_q;
    always_ff @(posedge clk_i) begin
      exact_q <= cal_t'(exact >> CALIB_SHIFT);
    end

    `VY_ASSERT(a_carry_save_exact, slot_valid_q[SLOT_STAGES][s] |-> (rows == exact_q))
  end
`endif

  `VY_ASSERT(a_jet_row_reads,
             row_ctl_i.valid && (cand_valid != '0) |-> ram_rd && !ram_wr && ram_addr == row_bin)

`ifdef VY_ASSERTIONS_ON
  // LAST WRITE SEEN BY LATER ROWS
  // Every row that reads the bin of the last software write after it landed
  // must get exactly the word written, so no row goes back to the old one.
  logic written_q;
  logic row_after_write_q;
  eta_bin_t written_bin_q;
  calib_word_t written_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
      row_after_write_q <= 1'b0;
    end else begin
      written_q <= written_q || acc_wr;
      row_after_write_q <= row_rd && written_q && (row_bin == written_bin_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_wr) begin
      written_bin_q  <= ram_addr;
      written_word_q <= ram_wdata;
    end
  end

  `VY_ASSERT(a_rows_after_write_agree, row_after_write_q |-> ram_rdata == written_word_q)
`endif

  `VY_COVER(c_write_retry, acc_state_q == ACC_MERGE && lut_req_i.write && row_rd)
  `VY_COVER(c_read_waits, acc_state_q == ACC_READ && row_rd)
  `VY_COVER(c_write_between_rows, acc_wr && row_ctl_i.valid)

endmodule
