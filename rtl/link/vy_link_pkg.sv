// Types and constants shared by the link receivers and the aligner.
package vy_link_pkg;

  // Each module of the unit uses only some of these constants.
  /* verilator lint_off UNUSEDPARAM */

  import vy_pkg::*;

  // FRAMES
  localparam int unsigned WORD_W = 32;
  localparam int unsigned INDEX_W = $clog2(FRAME_WORDS);  // word index in a frame, 0 to 65
  localparam logic [INDEX_W-1:0] INDEX_TRAILER = INDEX_W'(FRAME_WORDS - 1);
  localparam int unsigned CRC_W = 32;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'hEDB88320;  // zlib polynomial, reflected
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFFFFFF;

  typedef enum logic [1:0] {
    PARSE_HEADER,
    PARSE_BODY,
    PARSE_HUNT
  } parse_e;

  // SKEW FIFO
  localparam int unsigned FIFO_ENTRY_W = ROW_W + WORD_W;

  // ALIGNER PHASES
  // The aligner's phase counter runs from the lanes' period start, which is
  // PERIOD_LEAD clocks before phase 0, so its points are the PHASE_* points
  // of the event plus PERIOD_LEAD.
  localparam int unsigned PERIOD_ROW0_DUE = PHASE_ROW0_DUE + PERIOD_LEAD;  // 13
  localparam int unsigned PERIOD_ROW_LAST_DUE = PERIOD_ROW0_DUE + N_ROWS - 1;  // 76
  localparam int unsigned PERIOD_VERDICT = PHASE_VERDICT + PERIOD_LEAD;  // 78
  localparam int unsigned PERIOD_VERDICT_LOAD = PERIOD_VERDICT - 1;  // 77
  localparam int unsigned PERIOD_RELEASE = PHASE_RELEASE + PERIOD_LEAD;  // 79
  localparam int unsigned PERIOD_READ0 = PERIOD_RELEASE - 2;  // 77
  localparam int unsigned PHASE_LAST = EVENT_CLKS - 1;

  typedef enum logic [2:0] {
    ALIGN_IDLE,
    ALIGN_SEARCH,
    ALIGN_ARMED,
    ALIGN_RUN,
    ALIGN_DRAIN
  } align_state_e;

  // LOCK SEARCH
  // The search counter holds q of the words now leaving the receivers.
  localparam int unsigned Q_W = 9;
  localparam int unsigned H_W = 7;  // (q - PERIOD_LEAD) mod 81
  localparam int unsigned N_WINDOWS_LOCK = 2;
  localparam int unsigned N_RECORDS = N_WINDOWS_LOCK * N_LANES;
  localparam int unsigned RECORD_IDX_W = $clog2(N_RECORDS);
  localparam int unsigned LOCK_E_W = BCID_W + 1;  // crossing ID plus offset before reduction
  localparam int unsigned LOCK_REDUCE_Q = LOCK_WINDOW_B + EVENT_CLKS;  // 243
  localparam int unsigned LOCK_REDUCE_STEPS = LOCK_E_W;
  localparam int unsigned LOCK_CAND_Q = LOCK_RECORD_END;  // 324
  localparam int unsigned LOCK_PIPE = 4;
  localparam int unsigned LOCK_DECIDE_Q = LOCK_CAND_Q + N_RECORDS + LOCK_PIPE;  // 400
  localparam int unsigned LOCK_FIRST_Q = LOCK_START_MIN - RX_DELAY;  // 403
  localparam int unsigned LOCK_EVENTS_TO_START = LOCK_START_MIN / EVENT_CLKS;  // 5
  localparam logic [Q_W-1:0] SEARCH_Q_START = Q_W'((1 << Q_W) - RX_DELAY);
  localparam logic [H_W-1:0] SEARCH_QM_START = H_W'(EVENT_CLKS - RX_DELAY - PERIOD_LEAD);
  // q mod 81 at the lane input in the clock after the decision. The period
  // phase there is this value less the winner's h.
  localparam int unsigned PHASE_AT_DECISION = (LOCK_DECIDE_Q + 1 + RX_DELAY) % EVENT_CLKS;

  // RECEIVER TO ALIGNER
  // Header and frame-end events leave the receiver RX_DELAY clocks after the
  // word reached the lane input, like the rows at the FIFO head.
  typedef struct packed {
    logic header;
    logic header_ok;  // marker and lane number
    logic [SLOT_W-1:0] slot;
    bcid_t bcid;
    logic frame_end;
    logic length_error;
    logic crc_error;
    logic overflow;
    logic head_valid;
    row_t head_row;
    logic [WORD_W-1:0] head_data;
  } rx_to_align_t;

  // Every field comes from a flop. The receiver pops the due row when it is at
  // the head and otherwise flushes the FIFO and discards the rest of the frame.
  typedef struct packed {
    logic take;  // rows of a header reported now go into the FIFO
    logic cancel;  // flush the FIFO and discard the frame taken at the last period start
    logic due;
    row_t due_row;
  } align_to_rx_t;

  // Arrival state of one lane for the event of the current period.
  typedef struct packed {
    logic has_frame;
    logic in_frame;  // the frame in progress is the event's frame
    logic header_error;  // marker, lane number or crossing ID
    logic [SLOT_W-1:0] slot;  // compared with SLOT at the verdict
    logic length_error;
    logic crc_error;
    logic complete;
    logic overflow;
    logic late;
  } lane_state_t;

  // HELPERS
  function automatic logic [CRC_W-1:0] crc32_word(input logic [CRC_W-1:0] crc,
                                                  input logic [WORD_W-1:0] data);
    logic [CRC_W-1:0] value;
    value = crc ^ data;
    for (int b = 0; b < WORD_W; b++) begin
      value = value[0] ? ((value >> 1) ^ CRC_POLY) : (value >> 1);
    end
    return value;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
