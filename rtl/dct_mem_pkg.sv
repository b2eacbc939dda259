// Types shared by the table memory units and their monitor port

package dct_mem_pkg;

  import dct_pkg::*;

  localparam int JET_POSITIONS = 2;

  // Every slice and the maintenance engine add at most one to a count in a cycle,
  // so a count is as wide as the number of sources at the largest region
  localparam int EVENT_SOURCES_MAX = GRID_MAX * GRID_MAX / 32 + JET_POSITIONS + 1;
  localparam int EVENT_COUNT_W = $clog2(EVENT_SOURCES_MAX + 1);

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

  // Memory events of one cycle for the monitor, as counts. The read kind index
  // is 0 datapath, 1 scrub, 2 APB, and the table index 0 CAL, 1 JET.
  localparam int TABLES = 2;
  localparam int MON_EVENT_W = 6;

  typedef logic [MON_EVENT_W-1:0] mon_count_t;

  typedef struct packed {
    mon_count_t [TABLES-1:0][BANKS-1:0][MON_READ_KINDS-1:0] corrected;
    mon_count_t [TABLES-1:0][BANKS-1:0][MON_READ_KINDS-1:0] ue;
    mon_count_t                                             wb_done;
    mon_count_t                                             wb_dropped;
    logic [BANKS-1:0]                                       scrub_pass;
  } dct_mem_mon_t;

  // Kinds of read that use a slice decoder
  typedef enum logic [1:0] {
    READ_DATAPATH = 2'd0,
    READ_SCRUB = 2'd1,
    READ_APB = 2'd2
  } dct_mem_read_e;

endpackage
