// Frame check results of the link ingest unit

package dct_lnk_pkg;

  import dct_pkg::*;

  localparam int TAP_W = $clog2(DESKEW_TAPS);
  localparam int WORD_INDEX_W = $clog2(WORDS_PER_XING);
  localparam int PAYLOAD_W = TOWERS_PER_LANE * RAW_TOWER_W;
  localparam int RUN_W = $clog2(BAD_RUN_UNLOCK);

  // One lane's frame check, each bit set when that check failed
  typedef struct packed {
    logic word_invalid;
    logic marker;
    logic lane_id;
    logic bcn;
    logic bc0;
    logic crc;
  } dct_lnk_check_t;

  // Error summary of one checked crossing, for the monitor. Each kind is the OR
  // over the aligned lanes, and valid is a one-cycle strobe.
  typedef struct packed {
    logic valid;
    dct_lnk_check_t kinds;
    logic lane_lost;
    logic lane_relocked;
  } dct_lnk_err_t;

endpackage
