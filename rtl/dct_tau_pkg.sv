// Widths and types shared by the tau finder and its children

package dct_tau_pkg;

  import dct_pkg::*;

  // Footprint of the cluster and reach of the isolation window
  localparam int TAU_ETA_SPAN = 2 * TAU_ETA_REACH + 1;
  localparam int TAU_PHI_SPAN = 2 * TAU_PHI_REACH + 1;
  localparam int TAU_ISO_SPAN = 2 * TAU_ISO_REACH + 1;

  // Column sums over 3 and 7 rows
  localparam int TAU_COLUMN3_W = TOWER_ET_W + 2;
  localparam int TAU_COLUMN7_W = TOWER_ET_W + 3;

  // W * 128 and C * (128 + TAU_ISO_RATIO)
  localparam int TAU_SCALE_W = RATIO_W + 1;
  localparam int TAU_PRODUCT_W = TAU_WINDOW_W + RATIO_FRAC;

  localparam logic [TAU_ET_W-1:0] TAU_ET_MAX = '1;

  // Sums of one core tower after stage 2
  typedef struct packed {
    logic seed;
    logic side;
    logic [TAU_CLUSTER_W-1:0] cluster;
    logic [TAU_WINDOW_W-1:0] window;
  } dct_tau_sums_t;

  // Candidate of one core tower, before it gets its slot
  typedef struct packed {
    logic valid;
    logic side;
    logic iso;
    logic [TAU_ET_W-1:0] et;
  } dct_tau_result_t;

endpackage
