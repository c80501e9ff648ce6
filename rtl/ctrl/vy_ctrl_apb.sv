// APB4 slave of the register block: decode, access sequencing and table windows.
`include "vy_assert.svh"

module vy_ctrl_apb
  import vy_pkg::*;
  import vy_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_STRB_W-1:0] pstrb_i,
    output logic                  pready_o,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,

    // Register targets
    input  logic                     init_done_i,
    input  logic                     commit_pending_i,
    output logic                     ctrl_write_o,
    output logic                     stage_write_o,
    output logic                     ctrl_read_o,
    output logic                     stage_read_o,
    output logic                     counter_read_o,
    output logic [COUNTER_IDX_W-1:0] index_o,
    output logic [   APB_DATA_W-1:0] wdata_o,
    output logic [   APB_DATA_W-1:0] wmask_o,
    input  logic [   APB_DATA_W-1:0] ctrl_rdata_i,
    input  logic [   APB_DATA_W-1:0] stage_rdata_i,
    input  logic [   APB_DATA_W-1:0] counter_rdata_i,

    // Table windows
    output tbl_req_t mask_req_o,
    input  tbl_rsp_t mask_rsp_i,
    output tbl_req_t hot_req_o,
    input  tbl_rsp_t hot_rsp_i,
    output tbl_req_t lut_req_o,
    input  tbl_rsp_t lut_rsp_i,
    output tbl_req_t iso_req_o,
    input  tbl_rsp_t iso_rsp_i,

    // Spy buffer read port
    input  logic     [SPY_ADDR_W-1:0] spy_addr_i,
    output logic                      spy_advance_o,
    output tbl_req_t                  spy_req_o,
    input  tbl_rsp_t                  spy_rsp_i
);

  apb_state_e state_q;
  apb_state_e state_d;

  // TRANSFER CAPTURE
  logic [APB_ADDR_W-1:0] addr_q;
  logic [APB_DATA_W-1:0] wdata_q;
  logic [APB_STRB_W-1:0] strb_q;
  logic write_q;
  logic capture;

  // A transfer is taken from its setup phase, or from its access phase when
  // the setup phase fell in reset. The reset is released through a two-flop
  // synchronizer, so an access that starts in the first clock after rst_ni
  // rises shows its setup phase to this block while it is still in reset.
  assign capture = (state_q == APB_IDLE) && psel_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q  <= '0;
      wdata_q <= '0;
      strb_q  <= '0;
      write_q <= 1'b0;
    end else if (capture) begin
      addr_q  <= paddr_i;
      wdata_q <= pwdata_i;
      strb_q  <= pwrite_i ? pstrb_i : '0;
      write_q <= pwrite_i;
    end
  end

  // DECODE
  // The row fields are compared one bit wider, so that a row count that
  // fills the field (64 rows in 6 bits) keeps every row mapped.
  localparam logic [ROW_W:0] ROW_LIMIT = (ROW_W + 1)'(N_ROWS);

  function automatic logic row_mapped(input row_t row);
    return {1'b0, row} < ROW_LIMIT;
  endfunction

  region_e region_d;
  logic mapped_d;
  logic read_only_d;
  logic commit_wait_d;
  logic [COUNTER_IDX_W-1:0] index_d;
  logic [TBL_ADDR_W-1:0] tbl_addr_d;

  always_comb begin
    region_d = REGION_NONE;
    mapped_d = 1'b0;
    read_only_d = 1'b0;
    commit_wait_d = 1'b0;
    index_d = '0;
    tbl_addr_d = '0;

    if (addr_q < APB_ADDR_W'(4 * CTRL_WORDS)) begin
      region_d = REGION_CTRL;
      index_d = COUNTER_IDX_W'(addr_q[2+:CTRL_IDX_W]);
      mapped_d = 1'b1;
      read_only_d = (addr_q == REG_ID) || (addr_q == REG_STATUS) ||
          (addr_q == REG_CFG_ERROR_LO) || (addr_q == REG_CFG_ERROR_HI) ||
          (addr_q == REG_SPY_STATUS) || (addr_q == REG_SPY_EVENT);
      commit_wait_d = (addr_q == REG_COMMIT);

      // A spy data read goes out as a table request at the current address.
      if (addr_q == REG_SPY_DATA) begin
        region_d = REGION_SPY;
        tbl_addr_d = TBL_ADDR_W'(spy_addr_i);
        read_only_d = 1'b1;
      end
    end else if (addr_q >= REG_LANE_ERR_BASE && addr_q < COUNTER_END) begin
      region_d = REGION_COUNTER;
      index_d = counter_index(addr_q);
      mapped_d = counter_mapped(index_d);
      read_only_d = 1'b1;
    end else if (addr_q >= STAGE_BASE && addr_q < STAGE_END) begin
      region_d = REGION_STAGE;
      index_d = COUNTER_IDX_W'(addr_q[2+:STAGE_IDX_W]);
      mapped_d = (STAGE_IMPL[addr_q[2+:STAGE_IDX_W]] != '0);
      commit_wait_d = 1'b1;
    end else if (addr_q >= MASK_WINDOW_BASE && addr_q < MASK_WINDOW_END) begin
      // row in 9:4, word in 3:2
      region_d = REGION_MASK;
      tbl_addr_d = TBL_ADDR_W'(addr_q[WORD_LSB+:MASK_ENTRY_W]);
      mapped_d = row_mapped(addr_q[MASK_ROW_LSB+:ROW_W]) &&
          (addr_q[WORD_LSB+:MASK_WORD_W] < MASK_WORD_W'(MASK_WORDS_PER_ROW));
    end else if (addr_q >= LUT_WINDOW_BASE && addr_q < LUT_WINDOW_END) begin
      region_d   = REGION_LUT;
      tbl_addr_d = TBL_ADDR_W'(addr_q[WORD_LSB+:LUT_ENTRY_W]);
      mapped_d   = 1'b1;
    end else if (addr_q >= EG_ISO_WINDOW_BASE && addr_q < ISO_WINDOW_END) begin
      // kind from the window, eta bin in 9:6, ET bin in 5:2
      region_d   = REGION_ISO;
      tbl_addr_d = TBL_ADDR_W'({addr_q >= TAU_ISO_WINDOW_BASE, addr_q[WORD_LSB+:ISO_ENTRY_W-1]});
      mapped_d   = 1'b1;
    end else if (addr_q >= HOT_WINDOW_BASE && {1'b0, addr_q} < HOT_WINDOW_END) begin
      // row in 14:9, phi in 8:2
      region_d = REGION_HOT;
      tbl_addr_d = TBL_ADDR_W'(addr_q[WORD_LSB+:HOT_ENTRY_W]);
      mapped_d = row_mapped(addr_q[HOT_ROW_LSB+:ROW_W]) &&
          (addr_q[WORD_LSB+:PHI_W] < PHI_W'(N_PHI));
      read_only_d = 1'b1;
    end

    if (addr_q[1:0] != 2'b00) begin
      mapped_d = 1'b0;
    end
  end

  region_e region_q;
  logic mapped_q;
  logic read_only_q;
  logic commit_wait_q;
  logic [COUNTER_IDX_W-1:0] index_q;
  logic [TBL_ADDR_W-1:0] tbl_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_q <= REGION_NONE;
      mapped_q <= 1'b0;
      read_only_q <= 1'b0;
      commit_wait_q <= 1'b0;
      index_q <= '0;
      tbl_addr_q <= '0;
    end else if (state_q == APB_DECODE) begin
      region_q <= region_d;
      mapped_q <= mapped_d;
      read_only_q <= read_only_d;
      commit_wait_q <= commit_wait_d;
      index_q <= index_d;
      tbl_addr_q <= tbl_addr_d;
    end
  end

  // ACCESS
  logic is_table;
  logic access_error;
  logic write_blocked;
  logic tbl_ack;
  logic [APB_DATA_W-1:0] tbl_rdata;

  assign is_table = (region_q == REGION_MASK) || (region_q == REGION_LUT) ||
      (region_q == REGION_ISO) || (region_q == REGION_HOT) || (region_q == REGION_SPY);
  assign access_error = !mapped_q || (write_q && read_only_q) ||
      (write_q && is_table && strb_q != '1);
  assign write_blocked = commit_wait_q && commit_pending_i;

  always_comb begin
    unique case (region_q)
      REGION_MASK: begin
        tbl_ack   = mask_rsp_i.ack;
        tbl_rdata = mask_rsp_i.rdata;
      end
      REGION_HOT: begin
        tbl_ack   = hot_rsp_i.ack;
        tbl_rdata = hot_rsp_i.rdata;
      end
      REGION_SPY: begin
        tbl_ack   = spy_rsp_i.ack;
        tbl_rdata = spy_rsp_i.rdata;
      end
      REGION_ISO: begin
        tbl_ack   = iso_rsp_i.ack;
        tbl_rdata = iso_rsp_i.rdata;
      end
      default: begin
        tbl_ack   = lut_rsp_i.ack;
        tbl_rdata = lut_rsp_i.rdata;
      end
    endcase
  end

  logic exec_ok;
  assign exec_ok = (state_q == APB_EXEC) && !access_error && !is_table;

  assign ctrl_write_o = exec_ok && write_q && (region_q == REGION_CTRL) && !write_blocked;
  assign stage_write_o = exec_ok && write_q && (region_q == REGION_STAGE) && !write_blocked;
  assign ctrl_read_o = exec_ok && !write_q && (region_q == REGION_CTRL);
  assign stage_read_o = exec_ok && !write_q && (region_q == REGION_STAGE);
  assign counter_read_o = exec_ok && !write_q && (region_q == REGION_COUNTER);
  assign index_o = index_q;
  assign wdata_o = wdata_q;
  assign wmask_o = {{8{strb_q[3]}}, {8{strb_q[2]}}, {8{strb_q[1]}}, {8{strb_q[0]}}};

  // STATE
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      APB_IDLE: begin
        if (capture) state_d = APB_DECODE;
      end
      APB_DECODE: begin
        state_d = APB_EXEC;
      end
      APB_EXEC: begin
        if (access_error) begin
          state_d = APB_DONE;
        end else if (is_table) begin
          // The spy buffer has no initialization, so its reads never wait for it.
          if (init_done_i || region_q == REGION_SPY) state_d = APB_TABLE;
        end else if (write_q) begin
          if (!write_blocked) state_d = APB_DONE;
        end else begin
          state_d = APB_READ;
        end
      end
      APB_TABLE: begin
        if (tbl_ack) state_d = APB_DONE;
      end
      APB_READ: begin
        state_d = APB_DONE;
      end
      APB_DONE: begin
        state_d = APB_IDLE;
      end
      default: begin
        state_d = APB_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= APB_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // TABLE REQUEST
  // The write flag, address and data are shared by every table, and each
  // table has its own request flop, so every request bit leaves a register.
  localparam int unsigned TABLE_MASK = 0;
  localparam int unsigned TABLE_HOT = 1;
  localparam int unsigned TABLE_LUT = 2;
  localparam int unsigned TABLE_ISO = 3;
  localparam int unsigned TABLE_SPY = 4;
  localparam int unsigned N_TABLES = 5;

  logic req_write_q;
  logic [TBL_ADDR_W-1:0] req_addr_q;
  logic [APB_DATA_W-1:0] req_wdata_q;
  logic [N_TABLES-1:0] table_hit;
  logic [N_TABLES-1:0] table_req_q;

  always_comb begin
    table_hit             = '0;
    table_hit[TABLE_MASK] = region_q == REGION_MASK;
    table_hit[TABLE_HOT]  = region_q == REGION_HOT;
    table_hit[TABLE_LUT]  = region_q == REGION_LUT;
    table_hit[TABLE_ISO]  = region_q == REGION_ISO;
    table_hit[TABLE_SPY]  = region_q == REGION_SPY;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_write_q <= 1'b0;
      req_addr_q  <= '0;
      req_wdata_q <= '0;
      table_req_q <= '0;
    end else if (state_q == APB_EXEC && state_d == APB_TABLE) begin
      req_write_q <= write_q;
      req_addr_q  <= tbl_addr_q;
      req_wdata_q <= wdata_q;
      table_req_q <= table_hit;
    end else if (state_q == APB_TABLE && tbl_ack) begin
      table_req_q <= '0;
    end
  end

  tbl_req_t [N_TABLES-1:0] request;

  always_comb begin
    for (int t = 0; t < N_TABLES; t++) begin
      request[t].req   = table_req_q[t];
      request[t].write = req_write_q;
      request[t].addr  = req_addr_q;
      request[t].wdata = req_wdata_q;
    end
  end

  assign mask_req_o = request[TABLE_MASK];
  assign hot_req_o  = request[TABLE_HOT];
  assign lut_req_o  = request[TABLE_LUT];
  assign iso_req_o  = request[TABLE_ISO];
  assign spy_req_o  = request[TABLE_SPY];

  // The address advance is registered, so it lands in the clock of pready_o
  // and keeps the acknowledge off the increment.
  logic spy_advance_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spy_advance_q <= 1'b0;
    end else begin
      spy_advance_q <= (state_q == APB_TABLE) && tbl_ack && (region_q == REGION_SPY);
    end
  end

  assign spy_advance_o = spy_advance_q;

  // RESPONSE
  logic [APB_DATA_W-1:0] prdata_q;
  logic pslverr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      unique case (state_q)
        APB_DECODE: begin
          prdata_q  <= '0;
          pslverr_q <= 1'b0;
        end
        APB_EXEC: begin
          pslverr_q <= access_error;
        end
        APB_TABLE: begin
          if (tbl_ack && !write_q) prdata_q <= tbl_rdata;
        end
        APB_READ: begin
          unique case (region_q)
            REGION_CTRL: prdata_q <= ctrl_rdata_i;
            REGION_STAGE: prdata_q <= stage_rdata_i;
            default: prdata_q <= counter_rdata_i;
          endcase
        end
        default: begin
        end
      endcase
    end
  end

  assign pready_o  = (state_q == APB_DONE);
  assign prdata_o  = prdata_q;
  assign pslverr_o = pready_o && pslverr_q;

  // ASSERTIONS
  `VY_ASSERT_INIT(a_stage_index_fits, STAGE_IDX_W <= COUNTER_IDX_W)
  `VY_ASSERT_INIT(a_stage_span, 32'(STAGE_END - STAGE_BASE) == 4 * STAGE_WORDS)
  `VY_ASSERT(a_ready_in_access, pready_o |-> psel_i && penable_i)
  `VY_ASSERT(a_addr_stable, psel_i && (state_q != APB_IDLE) |-> paddr_i == addr_q)
  `VY_ASSERT(a_tbl_req_held, table_req_q != '0 && !tbl_ack |=> $stable(table_req_q)
                            && $stable({req_write_q, req_addr_q, req_wdata_q}))
  `VY_ASSERT(a_tbl_req_in_table, table_req_q != '0 |-> state_q == APB_TABLE)
  `VY_ASSERT(a_tbl_one_hot, $onehot0({mask_req_o.req, hot_req_o.req, lut_req_o.req, iso_req_o.req,
                                      spy_req_o.req}))
  `VY_ASSERT(a_tbl_after_init,
             mask_req_o.req || hot_req_o.req || lut_req_o.req || iso_req_o.req |-> init_done_i)
  `VY_ASSERT(a_no_write_while_pending, stage_write_o |-> !commit_pending_i)
  `VY_ASSERT(a_no_read_after_reset, ctrl_read_o |-> $past(rst_ni))
  `VY_ASSERT_KNOWN(a_pready_known, pready_o)
  `VY_COVER(c_write_waits, state_q == APB_EXEC && write_q && write_blocked)
  `VY_COVER(c_table_waits_init, state_q == APB_EXEC && is_table && !access_error && !init_done_i)

endmodule
