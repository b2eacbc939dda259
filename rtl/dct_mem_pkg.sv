// Types shared by the table memory units and their monitor port

package dct_mem_pkg;

  import dct_pkg::*;

  localparam int BANKS = 2;
  localparam int JET_POSITIONS = 2;
  localparam int EVENT_COUNT_W = 5;

  typedef logic [EVENT_COUNT_W-1:0] event_count_t;

  // Memory events of one cycle, as counts, indexed by bank
  typedef struct packed {
    event_count_t [BANKS-1:0] cal_corrected;
    event_count_t [BANKS-1:0] cal_ue;
    event_count_t [BANKS-1:0] jet_corrected;
    event_count_t [BANKS-1:0] jet_ue;
    event_count_t             scrub_ue;
    event_count_t             wb_done;
    event_count_t             wb_dropped;
  } dct_mem_counts_t;

  // Kinds of read that use a slice decoder
  typedef enum logic [1:0] {
    READ_DATAPATH = 2'd0,
    READ_SCRUB = 2'd1,
    READ_APB = 2'd2
  } dct_mem_read_e;

endpackage
