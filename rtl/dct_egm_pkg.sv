// Types shared by the e/gamma finder and its children

package dct_egm_pkg;

  import dct_pkg::*;

  localparam int V3_W = LAYER_ET_W + 2;
  localparam int T3_W = TOWER_ET_W + 2;
  localparam int T5_W = TOWER_ET_W + 3;

  // 3-high column sums of one evaluated row
  typedef struct packed {
    logic [V3_W-1:0] ecal3;
    logic [V3_W-1:0] hcal3;
    logic [T3_W-1:0] total3;
  } dct_egm_column_t;

  // Candidate of one core tower, before it gets its slot
  typedef struct packed {
    logic valid;
    logic fg;
    logic iso;
    logic [EG_ET_W-1:0] et;
  } dct_egm_result_t;

endpackage
