// Schedule and stored fields shared by the e/gamma and tau finders

package dct_window_pkg;

  import dct_pkg::*;

  // Step schedule
  localparam int STEPS = ROW_GROUPS;
  localparam int STEP_W = $clog2(STEPS);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(STEPS - 1);

  // Cycles from a step to its candidates in the slot array, which is also the
  // distance from the last step to the hand-off strobe
  localparam int RESULT_STAGES = WINDOW_STAGES;

  // Both finders start their steps in the cycle after this row group, so their
  // candidates are ready together. At CORE 16 the first tau step reads grid
  // row 8, the last row of group 2, and the e/gamma store of 12 rows leaves no
  // later start. The strobe cycle in dct_pkg comes from the same function.
  function automatic int first_step_group(input int core);
    return window_start_group(core);
  endfunction

  // Layer energies of a stored tower
  typedef struct packed {
    logic [LAYER_ET_W-1:0] hcal;
    logic [LAYER_ET_W-1:0] ecal;
  } dct_window_layers_t;

  // Flags of a stored tower
  typedef struct packed {
    logic spike;
    logic fg;
  } dct_window_flags_t;

endpackage
