// Ring layout and internal types of the spy

package dct_spy_pkg;

  import dct_pkg::*;

  // Ring words: word k of an entry sits in group k / 3 at row 4 * entry + k % 3
  localparam int WORD_W = 4;
  localparam int GROUPS = 3;
  localparam int GROUP_W = 2;
  localparam int WORDS_PER_GROUP = 3;
  localparam int ROW_SUB_W = 2;
  localparam int RING_ROW_W = SPY_ENTRY_W + ROW_SUB_W;
  localparam int RING_DEPTH = 1 << RING_ROW_W;
  localparam int LANES_PER_SRAM = 4;
  localparam int DATA_SRAM_W = LANES_PER_SRAM * LANE_WORD_W;
  localparam int OUT_SRAM_W = OUT_LANES * LANE_WORD_W;

  // Valid bits: one row per word, one bit per lane
  localparam int VALID_DEPTH = 2048;
  localparam int VALID_SRAM_W = 39;
  localparam int VALID_ADDR_W = $clog2(VALID_DEPTH);

  // SRAM numbers: 3 per data column from SRAM_ID_SPY, then valid bits and output
  localparam int SRAM_ID_SPY_VALID = SRAM_ID_SPY + 32;
  localparam int SRAM_ID_SPY_OUT = SRAM_ID_SPY + 33;

  localparam int LANE_FIELD_W = 6;
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(WORDS_PER_XING - 1);

  // Lane of a data SRAM row and of the output ring row
  localparam int SRAM_LANE_W = $clog2(LANES_PER_SRAM);
  localparam int OUT_LANE_W = $clog2(OUT_LANES);

  // Register fields that dct_pkg leaves to the spy
  localparam int SPY_CTRL_W = SPY_CTRL_STOP + 1;
  localparam int SPY_STATUS_ARMED = 0;
  localparam int SPY_STATUS_TRIGGERED = 1;
  localparam int SPY_STATUS_FROZEN = 2;
  localparam int SPY_STATUS_WAITING = 3;
  localparam int SPY_STATUS_PLAYING = 4;
  localparam int SPY_STATUS_BUSY = 5;
  localparam int SPY_STATUS_RESULT_LSB = 8;
  localparam int SPY_POSITION_NEXT_LSB = 0;
  localparam int SPY_POSITION_OLDEST_LSB = 8;
  localparam int SPY_POSITION_TRIGGER_LSB = 16;
  localparam int SPY_POSITION_FILLED_LSB = 24;
  localparam int SPY_DATA_VALID_BIT = 0;
  localparam int SPY_PLAY_LANES_W = 2 * APB_DATA_W;

  // Trigger enables, in SPY_CONFIG from SPY_CONFIG_TRIG_LANE_ERROR on
  localparam int SPY_TRIGGER_LANE_ERROR = 0;
  localparam int SPY_TRIGGER_LANE_LOST = 1;
  localparam int SPY_TRIGGER_MEM_UE = 2;
  localparam int SPY_TRIGGER_COMMIT_FAIL = 3;
  localparam int SPY_TRIGGER_SOURCES = 4;

  // One word position of a ring
  typedef struct packed {
    logic [SPY_ENTRY_W-1:0] entry;
    logic [WORD_W-1:0] word;
  } spy_slot_t;

  // Window access of the ring, from the register file
  typedef struct packed {
    logic valid;
    logic write;
    logic ring;
    spy_slot_t slot;
    logic [LANE_FIELD_W-1:0] lane;
    logic word_valid;
    logic [LANE_WORD_W-1:0] data;
  } spy_window_op_t;

  typedef enum logic [1:0] {
    PLAY_OFF  = 2'd0,
    PLAY_WAIT = 2'd1,
    PLAY_PASS = 2'd2
  } spy_play_state_e;

  typedef struct packed {
    logic armed;
    logic triggered;
    logic frozen;
    logic waiting;
    logic playing;
    logic busy;
    dct_play_result_e result;
  } spy_status_t;

  typedef struct packed {
    logic [SPY_COUNT_W-1:0] filled;
    logic [SPY_ENTRY_W-1:0] trigger;
    logic [SPY_ENTRY_W-1:0] oldest;
    logic [SPY_ENTRY_W-1:0] next;
  } spy_position_t;

  // Group and row of a word index, by comparison because the index is a signal
  function automatic logic [GROUP_W-1:0] word_group(input logic [WORD_W-1:0] word);
    if (word < WORD_W'(WORDS_PER_GROUP)) begin
      return GROUP_W'(0);
    end else if (word < WORD_W'(2 * WORDS_PER_GROUP)) begin
      return GROUP_W'(1);
    end
    return GROUP_W'(2);
  endfunction

  function automatic logic [RING_ROW_W-1:0] ring_row(input spy_slot_t slot);
    logic [WORD_W-1:0] base;
    base = WORD_W'(WORDS_PER_GROUP) * WORD_W'(word_group(slot.word));
    return {slot.entry, ROW_SUB_W'(slot.word - base)};
  endfunction

  function automatic logic [VALID_ADDR_W-1:0] valid_row(input spy_slot_t slot);
    return VALID_ADDR_W'({slot.entry, slot.word});
  endfunction

endpackage
