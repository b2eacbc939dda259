// Shared widths, constants and interface structs of the dct block

package dct_pkg;

  // Region and link geometry
  localparam int CORE_MAX = 16;
  localparam int HALO = 4;
  localparam int GRID_MAX = CORE_MAX + 2 * HALO;
  localparam int LANES_MAX = GRID_MAX * GRID_MAX / 16;
  localparam int LANE_WORD_W = 64;
  localparam int WORDS_PER_XING = 9;
  localparam int TOWERS_PER_LANE = 16;
  localparam int LANE_PATCH = 4;
  localparam int DESKEW_MAX = 4;
  localparam int BAD_RUN_UNLOCK = 3;
  localparam int SYNC_MARKER_W = 8;
  localparam logic [SYNC_MARKER_W-1:0] SYNC_MARKER = SYNC_MARKER_W'('hBC);
  localparam int LANE_ID_W = 8;

  // Tower position inside the core
  localparam int CORE_ETA_W = $clog2(CORE_MAX);
  localparam int CORE_PHI_W = $clog2(CORE_MAX);

  // Crossing schedule
  localparam int PHASES = 9;
  localparam int PHASE_W = 4;
  localparam int DATA_PHASES = 8;
  localparam logic [PHASE_W-1:0] MAINT_PHASE = PHASE_W'(8);
  localparam int ROW_GROUPS = DATA_PHASES;
  localparam int ROW_GROUP_W = $clog2(ROW_GROUPS);
  localparam logic [ROW_GROUP_W-1:0] LAST_ROW_GROUP = ROW_GROUP_W'(ROW_GROUPS - 1);
  localparam int LATENCY = 72;
  localparam int FIRST_BCN = 2;
  localparam int DRAIN_XINGS = 9;
  localparam int BCN_W = 12;
  localparam int ORBIT_W = 24;
  localparam int EPOCH_W = 8;
  localparam logic [BCN_W-1:0] ORBIT_LEN_RESET = BCN_W'(3564);
  localparam logic [BCN_W-1:0] ORBIT_LEN_MIN = BCN_W'(16);

  // Region geometry as functions of the core edge
  function automatic int grid_edge(input int core);
    return core + 2 * HALO;
  endfunction

  function automatic int lane_count(input int core);
    return grid_edge(core) * grid_edge(core) / (LANE_PATCH * LANE_PATCH);
  endfunction

  // Towers of one row group, read in one data phase
  function automatic int towers_per_cycle(input int core);
    return grid_edge(core) * grid_edge(core) / DATA_PHASES;
  endfunction

  // Core rows that one e/gamma, tau or jet step evaluates
  function automatic int rows_per_step(input int core);
    return core / DATA_PHASES;
  endfunction

  // Halo exchange. Directions in the bit order of HX_CTRL.TX_EN and RX_EN, each
  // naming the side where the neighbour sits.
  localparam int HX_DELAY = 2;
  localparam int HX_DIRS = 8;
  localparam int HX_HOP_W = 5;
  localparam int HX_HOP_MAX = (1 << HX_HOP_W) - 1;
  localparam int HX_CORE_DELAY_MAX = HX_DELAY + HX_HOP_MAX;
  localparam int HX_DIR_ETA_PLUS = 0;
  localparam int HX_DIR_ETA_MINUS = 1;
  localparam int HX_DIR_PHI_PLUS = 2;
  localparam int HX_DIR_PHI_MINUS = 3;
  localparam int HX_DIR_ETA_PLUS_PHI_PLUS = 4;
  localparam int HX_DIR_ETA_MINUS_PHI_PLUS = 5;
  localparam int HX_DIR_ETA_PLUS_PHI_MINUS = 6;
  localparam int HX_DIR_ETA_MINUS_PHI_MINUS = 7;
  localparam int HX_DIR_NONE = -1;

  // Deskew span S of each alignment mode: the lock window is S + 1 offsets, the read
  // point the window's first word plus S, and the relock range taps 0 to 2 * S
  localparam int DESKEW_SPAN_DUPLICATED = 4;
  localparam int DESKEW_SPAN_EXCHANGE = 5;
  localparam int DESKEW_TAPS = 2 * DESKEW_SPAN_EXCHANGE + 1;

  localparam int HX_LANES_MAX = 4 * (CORE_MAX / LANE_PATCH) + 4;

  function automatic int hx_lanes(input int core);
    return 4 * (core / LANE_PATCH) + 4;
  endfunction

  function automatic int lane_of_patch(input int core, input int patch_row,
                                       input int patch_column);
    return patch_row * (grid_edge(core) / LANE_PATCH) + patch_column;
  endfunction

  // Core lane forwarded on exchange output index: eta+, eta-, phi+ and phi- with
  // core/4 lanes each in patch order, then the four diagonals
  function automatic int hx_source_lane(input int core, input int index);
    int side;
    int last;
    int position;
    side = core / LANE_PATCH;
    last = grid_edge(core) / LANE_PATCH - 2;
    position = index % side;
    case (index < 4 * side ? index / side : 4 + index - 4 * side)
      HX_DIR_ETA_PLUS: return lane_of_patch(core, 1 + position, last);
      HX_DIR_ETA_MINUS: return lane_of_patch(core, 1 + position, 1);
      HX_DIR_PHI_PLUS: return lane_of_patch(core, last, 1 + position);
      HX_DIR_PHI_MINUS: return lane_of_patch(core, 1, 1 + position);
      HX_DIR_ETA_PLUS_PHI_PLUS: return lane_of_patch(core, last, last);
      HX_DIR_ETA_MINUS_PHI_PLUS: return lane_of_patch(core, last, 1);
      HX_DIR_ETA_PLUS_PHI_MINUS: return lane_of_patch(core, 1, last);
      default: return lane_of_patch(core, 1, 1);
    endcase
  endfunction

  // Direction of exchange output index
  function automatic int hx_output_dir(input int core, input int index);
    int side;
    side = core / LANE_PATCH;
    return index < 4 * side ? index / side : 4 + index - 4 * side;
  endfunction

  // Direction from which a halo lane is received, HX_DIR_NONE for a core lane
  function automatic int hx_lane_dir(input int core, input int lane);
    int patches;
    int patch_row;
    int patch_column;
    int eta_side;
    int phi_side;
    patches = grid_edge(core) / LANE_PATCH;
    patch_row = lane / patches;
    patch_column = lane % patches;
    eta_side = patch_column == 0 ? -1 : (patch_column == patches - 1 ? 1 : 0);
    phi_side = patch_row == 0 ? -1 : (patch_row == patches - 1 ? 1 : 0);
    if (phi_side == 0) begin
      return eta_side == 0 ? HX_DIR_NONE : (eta_side > 0 ? HX_DIR_ETA_PLUS : HX_DIR_ETA_MINUS);
    end
    if (eta_side == 0) begin
      return phi_side > 0 ? HX_DIR_PHI_PLUS : HX_DIR_PHI_MINUS;
    end
    if (phi_side > 0) begin
      return eta_side > 0 ? HX_DIR_ETA_PLUS_PHI_PLUS : HX_DIR_ETA_MINUS_PHI_PLUS;
    end
    return eta_side > 0 ? HX_DIR_ETA_PLUS_PHI_MINUS : HX_DIR_ETA_MINUS_PHI_MINUS;
  endfunction

  // Lane ID that a halo lane carries when its direction receives through the
  // exchange: the halo patch moved core/4 patches towards the core in each
  // coordinate where it lies in the halo
  function automatic int hx_source_id(input int core, input int lane);
    int patches;
    int patch_row;
    int patch_column;
    patches = grid_edge(core) / LANE_PATCH;
    patch_row = lane / patches;
    patch_column = lane % patches;
    if (patch_column == 0) begin
      patch_column = core / LANE_PATCH;
    end else if (patch_column == patches - 1) begin
      patch_column = patches - 1 - core / LANE_PATCH;
    end
    if (patch_row == 0) begin
      patch_row = core / LANE_PATCH;
    end else if (patch_row == patches - 1) begin
      patch_row = patches - 1 - core / LANE_PATCH;
    end
    return lane_of_patch(core, patch_row, patch_column);
  endfunction

  // Word in the alignment register at which the link and the spy sample ORBIT_LEN
  // for the next crossing
  localparam int ORBIT_LEN_WORD = 5;

  // Cycles from the end of the post-reset clear to the first lane word used
  localparam int LANE_START_DELAY = 2;

  // Tower fields
  localparam int LAYER_ET_W = 10;
  localparam int TOWER_ET_W = 11;
  localparam int FLAG_W = 2;
  localparam int RAW_TOWER_W = 2 * LAYER_ET_W + FLAG_W;
  localparam logic [LAYER_ET_W-1:0] LAYER_ET_SAT = '1;
  localparam int FLAG_FG = 0;
  localparam int FLAG_SPIKE = 1;

  // Calibration fields, one layer
  localparam int PED_W = 8;
  localparam int GAIN_W = 9;
  localparam int GAIN_FRAC = 7;
  localparam int THR_W = 10;
  localparam int CAL_LAYER_W = PED_W + GAIN_W + THR_W;
  localparam int CAL_TOWER_W = 2 * CAL_LAYER_W;
  localparam int CAL_TOWERS_PER_ROW = 4;

  // e/gamma
  localparam int EG_ET_W = 14;
  localparam int EG_RING_W = 15;
  localparam int RATIO_W = 8;
  localparam int RATIO_FRAC = 7;

  // Taus
  localparam int TAU_ET_W = 14;
  localparam int TAU_STRIP_W = TOWER_ET_W + 2;
  localparam int TAU_CLUSTER_W = TOWER_ET_W + 4;
  localparam int TAU_WINDOW_W = TOWER_ET_W + 6;
  localparam int TAU_ISO_W = TOWER_ET_W + 6;
  localparam int TAU_FLOOR_W = 16;
  localparam int TAU_ETA_REACH = 1;
  localparam int TAU_PHI_REACH = 2;
  localparam int TAU_ISO_REACH = 3;
  localparam int TAU_TOP_N = 4;

  // Jets
  localparam int JET_RAW_W = 18;
  localparam int JET_STRIP_W = 15;
  localparam int JET_ET_W = 16;
  localparam int PU_FACTOR_W = 8;
  localparam int PU_FACTOR_FRAC = 5;
  localparam int JET_CODE_W = 6;
  localparam int JET_CODE_SHIFT = 4;
  localparam int JET_GAIN_W = 11;
  localparam int JET_GAIN_FRAC = 8;
  localparam int JET_OFFSET_W = 10;
  localparam int JET_ENTRY_W = 27;
  localparam int JET_ENTRIES_PER_ROW = 8;
  localparam int JET_BLOCK = 4;
  localparam int JET_BLOCK_OFFSET_W = $clog2(JET_BLOCK);

  // Sums
  localparam int SUM_W = 20;
  localparam int PHI_BIN_W = 8;
  localparam int PHI_BINS = 144;
  localparam int PHI_RING_ROWS = 80;
  localparam int PHI_OFFSET_W = 7;
  localparam int TRIG_W = 16;
  localparam int TRIG_FRAC = 14;
  localparam int CORDIC_ITER = 16;
  localparam int CORDIC_GUARD = 8;
  localparam int ANGLE_TURN = 36864;
  localparam int CORDIC_GAIN_Q16 = 39797;

  // Output lists
  localparam int TOP_N = 12;
  localparam int OUT_LANES = 2;

  // Table memory
  localparam int BANKS = 2;
  localparam int ROW_W = 256;
  localparam int ROW_DATA_W = 222;
  localparam int SLOTS = 28;
  localparam int RS_CHECK = 3;
  localparam int TABLE_SRAM_DEPTH = 64;
  localparam int TABLE_ROW_ADDR_W = 6;
  localparam int DEC_LATENCY = dct_rs_pkg::DEC_LATENCY;
  localparam int MEM_RD_EXTRA = 1;
  localparam int MEM_RD_LATENCY = 1 + MEM_RD_EXTRA + DEC_LATENCY;
  localparam int APB_WORDS_PER_ROW = 7;
  localparam int CHECKSUM_W = 32;

  // Crossing schedule of the units, in cycles after P0 (the CAL read of row group 0).
  // Row group k leaves dct_cal at P0 + CAL_ROW_DELAY + k.
  localparam int CAL_ROW_DELAY = MEM_RD_LATENCY + 2;
  localparam int WINDOW_STEPS = DATA_PHASES;
  localparam int WINDOW_STAGES = 4;
  localparam int JET_READ_XING = 3;
  localparam int JET_CALIB_STAGES = 3;
  localparam int SUM_JET_DELAY = 15;
  localparam int SRT_JET_WIRES_MIN = 16;
  localparam int SRT_JET_LAYERS_PER_STAGE = 2;

  // The e/gamma and tau steps start after this row group. Earlier, a step would read
  // rows not yet stored, and later, the last steps would read rows that the next
  // crossing has already overwritten.
  function automatic int window_start_group(input int core);
    return (core == CORE_MAX) ? 2 : 4;
  endfunction

  // egm_srt_valid and tau_srt_valid
  function automatic int window_done(input int core);
    return CAL_ROW_DELAY + window_start_group(core) + WINDOW_STEPS + WINDOW_STAGES;
  endfunction

  // jet_all_valid. Each JET position reads one slot a phase from the phase 0 that comes
  // JET_READ_XING crossings after P0.
  function automatic int jet_done(input int core);
    int slots_per_position;
    slots_per_position = core * core / 32;
    return JET_READ_XING * PHASES + slots_per_position - 1 + MEM_RD_LATENCY + JET_CALIB_STAGES;
  endfunction

  // Register stages of a Batcher odd-even merge sort network
  function automatic int sort_stages(input int wires, input int layers_per_stage);
    int log_wires;
    log_wires = $clog2(wires);
    return (log_wires * (log_wires + 1) / 2 + layers_per_stage - 1) / layers_per_stage;
  endfunction

  // The jet network has at least 16 wires, so it is as deep at CORE 8 as at CORE 16
  function automatic int srt_jet_wires(input int core);
    int jet_slots;
    jet_slots = core * core / 16;
    return (jet_slots > SRT_JET_WIRES_MIN) ? 1 << $clog2(jet_slots) : SRT_JET_WIRES_MIN;
  endfunction

  // srt_out_valid, one output register after the jet network
  function automatic int srt_done(input int core);
    return jet_done(core) + sort_stages(srt_jet_wires(core), SRT_JET_LAYERS_PER_STAGE) + 1;
  endfunction

  // sum_out_valid
  function automatic int sum_done(input int core);
    return jet_done(core) + SUM_JET_DELAY;
  endfunction

  // SRAM instance numbers seen by the upset injector
  localparam int SRAM_ID_CAL_A = 0;
  localparam int SRAM_ID_CAL_B = 32;
  localparam int SRAM_ID_JET_A = 64;
  localparam int SRAM_ID_JET_B = 96;
  localparam int SRAM_ID_SPY = 128;

  // APB
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = APB_DATA_W / 8;
  localparam int APB_PROT_W = 3;

  // Table window addressing
  localparam int WINDOW_ROW_W = 8;
  localparam int WINDOW_WORD_W = 3;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_CAPS = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_CTRL = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_STATUS = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_LANE_MASK_LO = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] REG_LANE_MASK_HI = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] REG_LANE_ALIGNED_LO = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_LANE_ALIGNED_HI = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] REG_ORBIT_LEN = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] REG_ORBIT_PRESET = 16'h002C;
  localparam logic [APB_ADDR_W-1:0] REG_BCN = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] REG_ORBIT = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] REG_HX_CTRL = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_CTRL = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_STATUS = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT_CRC = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT_ORBIT = 16'h004C;
  localparam logic [APB_ADDR_W-1:0] REG_WALK_CRC = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] REG_TABLE_CLEAR = 16'h0054;
  localparam logic [APB_ADDR_W-1:0] REG_PARAM_A = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] REG_MON_BASE = 16'h0200;
  localparam logic [APB_ADDR_W-1:0] REG_SPY_BASE = 16'h0400;
  localparam logic [APB_ADDR_W-1:0] REG_PARAM_B = 16'h0180;
  localparam logic [APB_ADDR_W-1:0] WIN_CAL_A = 16'h4000;
  localparam logic [APB_ADDR_W-1:0] WIN_JET_A = 16'h6000;
  localparam logic [APB_ADDR_W-1:0] WIN_CAL_B = 16'h8000;
  localparam logic [APB_ADDR_W-1:0] WIN_JET_B = 16'hA000;
  localparam int PARAM_WORDS = 12;

  // CAPS fields
  localparam int CAPS_EGM = 0;
  localparam int CAPS_SPY = 1;
  localparam int CAPS_TAU = 2;
  localparam int CAPS_LANES_LSB = 8;
  localparam int CAPS_CORE_LSB = 16;
  localparam int CAPS_FIELD_W = 8;

  // Address fields and register bits of dct_cfg
  localparam int APB_BYTE_W = $clog2(APB_STRB_W);
  localparam int WINDOW_WORD_LSB = APB_BYTE_W;
  localparam int WINDOW_ROW_LSB = WINDOW_WORD_LSB + WINDOW_WORD_W;
  localparam int WINDOW_TABLE_BIT = WINDOW_ROW_LSB + WINDOW_ROW_W;
  localparam int WINDOW_WORDS = 1 << WINDOW_WORD_W;
  localparam int PARAM_BLOCK_W = 7;
  localparam int PARAM_BANK_BIT = PARAM_BLOCK_W;
  localparam int PARAM_PAGE_LSB = PARAM_BLOCK_W + 1;
  localparam int PARAM_SLOT_W = PARAM_BLOCK_W - APB_BYTE_W;
  localparam int PARAM_INDEX_W = $clog2(PARAM_WORDS);
  localparam int LINK_STATUS_LOCKED = 0;
  localparam int LINK_STATUS_SEEKING = 1;
  localparam int LINK_STATUS_EXCHANGE = 2;
  localparam int CFG_STATUS_ACTIVE = 0;
  localparam int CFG_STATUS_BUSY = 1;
  localparam int CFG_STATUS_ARMED = 2;
  localparam int CFG_STATUS_ROLLBACK_PENDING = 3;
  localparam int CFG_STATUS_SHADOW_IN_USE = 4;
  localparam int CFG_STATUS_CONFIGURED = 5;
  localparam int CFG_STATUS_DIRTY = 6;
  localparam int CFG_STATUS_RESULT_LSB = 8;
  localparam int CFG_STATUS_EPOCH_LSB = 16;

  // Output header flags
  localparam int HDR_CONFIGURED = 0;
  localparam int HDR_MEM_UE = 1;
  localparam int HDR_PLAYBACK = 2;
  localparam int HDR_LANE_BAD = 3;
  localparam int HDR_BANK = 4;
  localparam int HDR_EGM = 5;
  localparam int HDR_TAU = 6;
  localparam int HEADER_FLAGS_W = 8;
  localparam int HEADER_SPARE_W =
      LANE_WORD_W - SYNC_MARKER_W - 1 - BCN_W - EPOCH_W - ORBIT_W - HEADER_FLAGS_W;

  // Spy registers
  localparam logic [APB_ADDR_W-1:0] REG_SPY_CTRL = 16'h0400;
  localparam logic [APB_ADDR_W-1:0] REG_SPY_CONFIG = 16'h0404;
  localparam logic [APB_ADDR_W-1:0] REG_SPY_STATUS = 16'h0408;
  localparam logic [APB_ADDR_W-1:0] REG_SPY_POSITION = 16'h040C;
  localparam logic [APB_ADDR_W-1:0] REG_SPY_PLAY = 16'h0410;
  localparam logic [APB_ADDR_W-1:0] REG_PLAY_LANES_LO = 16'h0414;
  localparam logic [APB_ADDR_W-1:0] REG_PLAY_LANES_HI = 16'h0418;
  localparam logic [APB_ADDR_W-1:0] REG_SPY_ADDR = 16'h0420;
  localparam logic [APB_ADDR_W-1:0] REG_SPY_DATA_LO = 16'h0424;
  localparam logic [APB_ADDR_W-1:0] REG_SPY_DATA_HI = 16'h0428;
  localparam logic [APB_ADDR_W-1:0] REG_SPY_DATA_VALID = 16'h042C;
  localparam logic [APB_ADDR_W-1:0] REG_SPY_TAG = 16'h0430;

  // Spy geometry and register fields
  localparam int SPY_ENTRIES = 64;
  localparam int SPY_ENTRY_W = 6;
  localparam int SPY_COUNT_W = SPY_ENTRY_W + 1;
  localparam int SPY_OUTPUT_DELAY = 80;
  localparam int SPY_CTRL_ARM = 0;
  localparam int SPY_CTRL_TRIGGER = 1;
  localparam int SPY_CTRL_PLAY = 2;
  localparam int SPY_CTRL_STOP = 3;
  localparam int SPY_CONFIG_TRIG_LANE_ERROR = 8;
  localparam int SPY_CONFIG_TRIG_LANE_LOST = 9;
  localparam int SPY_CONFIG_TRIG_MEM_UE = 10;
  localparam int SPY_CONFIG_TRIG_COMMIT_FAIL = 11;
  localparam int SPY_PLAY_LENGTH_LSB = 8;
  localparam int SPY_PLAY_LOOP = 16;
  localparam int SPY_PLAY_CAPTURE_OUT = 17;
  localparam int SPY_ADDR_WORD_LSB = 8;
  localparam int SPY_ADDR_ENTRY_LSB = 16;
  localparam int SPY_ADDR_RING = 24;

  // Playback results in SPY_STATUS
  typedef enum logic [2:0] {
    PLAY_RESULT_NONE = 3'd0,
    PLAY_RESULT_DONE = 3'd1,
    PLAY_RESULT_STOPPED = 3'd2,
    PLAY_RESULT_NO_BCN = 3'd3,
    PLAY_RESULT_RESYNC = 3'd4
  } dct_play_result_e;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h0DC7_0002;

  // Register windows served outside dct_cfg: MON at 0x0200-0x03FF, SPY at 0x0400-0x05FF
  localparam int UNIT_WINDOW_ADDR_W = 9;

  // Monitor registers
  localparam logic [APB_ADDR_W-1:0] REG_MON_STATUS = 16'h0200;
  localparam logic [APB_ADDR_W-1:0] REG_MON_ENABLE = 16'h0204;
  localparam logic [APB_ADDR_W-1:0] REG_MON_PENDING = 16'h0208;
  localparam logic [APB_ADDR_W-1:0] REG_MON_CLEAR = 16'h020C;
  localparam logic [APB_ADDR_W-1:0] REG_MON_INFO = 16'h0210;
  localparam logic [APB_ADDR_W-1:0] REG_MON_LANE_KIND = 16'h0240;
  localparam logic [APB_ADDR_W-1:0] REG_MON_MEM_CORR = 16'h0260;
  localparam logic [APB_ADDR_W-1:0] REG_MON_MEM_UE = 16'h0290;
  localparam logic [APB_ADDR_W-1:0] REG_MON_WB_DONE = 16'h02C0;
  localparam logic [APB_ADDR_W-1:0] REG_MON_WB_DROPPED = 16'h02C4;
  localparam logic [APB_ADDR_W-1:0] REG_MON_SCRUB_PASS = 16'h02C8;
  localparam logic [APB_ADDR_W-1:0] REG_MON_RESULT = 16'h02CC;
  localparam logic [APB_ADDR_W-1:0] REG_MON_SLVERR = 16'h02EC;
  localparam logic [APB_ADDR_W-1:0] REG_MON_OUT_MEM_UE = 16'h02F0;
  localparam logic [APB_ADDR_W-1:0] REG_MON_OUT_LANE_BAD = 16'h02F4;
  localparam logic [APB_ADDR_W-1:0] REG_MON_LANE = 16'h0300;

  // Monitor counter widths and layout
  localparam int MON_COUNT_W = 32;
  localparam int MON_LANE_COUNT_W = 16;
  localparam int MON_LANE_KINDS = 8;
  localparam int MON_READ_KINDS = 3;
  localparam int MON_MEM_COUNTERS = 12;
  localparam int MON_RESULTS = 7;

  // Counters with wide increments, in register order from REG_MON_LANE_KIND
  localparam int MON_WIDE_COUNTERS = 46;
  localparam int MON_CNT_LANE_KIND = 0;
  localparam int MON_CNT_MEM_CORR = 8;
  localparam int MON_CNT_MEM_UE = 20;
  localparam int MON_CNT_WB_DONE = 32;
  localparam int MON_CNT_WB_DROPPED = 33;
  localparam int MON_CNT_SCRUB_PASS = 34;
  localparam int MON_CNT_RESULT = 35;
  localparam int MON_CNT_SLVERR = 43;
  localparam int MON_CNT_OUT_MEM_UE = 44;
  localparam int MON_CNT_OUT_LANE_BAD = 45;

  // Lane kind counters, in register order
  localparam int MON_KIND_CRC = 0;
  localparam int MON_KIND_MARKER = 1;
  localparam int MON_KIND_LANE_ID = 2;
  localparam int MON_KIND_BCN = 3;
  localparam int MON_KIND_BC0 = 4;
  localparam int MON_KIND_VALID = 5;
  localparam int MON_KIND_LOST = 6;
  localparam int MON_KIND_BAD = 7;

  // Monitor status bits
  localparam int MON_STATUS_W = 17;
  localparam int MON_ST_LANE_ERROR = 0;
  localparam int MON_ST_ALIGN_LOST = 1;
  localparam int MON_ST_CAL_UE_A = 2;
  localparam int MON_ST_CAL_UE_B = 3;
  localparam int MON_ST_JET_UE_A = 4;
  localparam int MON_ST_JET_UE_B = 5;
  localparam int MON_ST_CORRECTED = 6;
  localparam int MON_ST_WB_DROPPED = 7;
  localparam int MON_ST_COMMIT_DONE = 8;
  localparam int MON_ST_COMMIT_FAILED = 9;
  localparam int MON_ST_ROLLBACK_DONE = 10;
  localparam int MON_ST_SLVERR = 11;
  localparam int MON_ST_SPY_TRIGGERED = 12;
  localparam int MON_ST_SPY_FROZEN = 13;
  localparam int MON_ST_PLAYBACK_DONE = 14;
  localparam int MON_ST_PLAYBACK_ERROR = 15;
  localparam int MON_ST_SATURATED = 16;

  // Banked parameter offsets inside a parameter block
  localparam int PAR_EPOCH = 0;
  localparam int PAR_EG_SEED_THR = 1;
  localparam int PAR_EG_HE_RATIO = 2;
  localparam int PAR_EG_ISO_RATIO = 3;
  localparam int PAR_JET_SEED_THR = 4;
  localparam int PAR_PU_FACTOR = 5;
  localparam int PAR_SUM_TOWER_THR = 6;
  localparam int PAR_HT_THR = 7;
  localparam int PAR_PHI_OFFSET = 8;
  localparam int PAR_TAU_SEED_THR = 9;
  localparam int PAR_TAU_ISO_FLOOR = 10;
  localparam int PAR_TAU_ISO_RATIO = 11;

  // Commit results
  typedef enum logic [3:0] {
    RESULT_NONE = 4'd0,
    RESULT_OK = 4'd1,
    RESULT_MISMATCH = 4'd2,
    RESULT_UE = 4'd3,
    RESULT_PAST = 4'd4,
    RESULT_CANCELLED = 4'd5,
    RESULT_RESYNC = 4'd6,
    RESULT_ROLLBACK = 4'd7
  } dct_result_e;

  // Tower from the link, as in the lane frame
  typedef struct packed {
    logic [FLAG_W-1:0] flags;
    logic [LAYER_ET_W-1:0] hcal;
    logic [LAYER_ET_W-1:0] ecal;
  } dct_raw_tower_t;

  // Calibrated tower
  typedef struct packed {
    logic masked;
    logic [FLAG_W-1:0] flags;
    logic [TOWER_ET_W-1:0] total;
    logic [LAYER_ET_W-1:0] hcal;
    logic [LAYER_ET_W-1:0] ecal;
  } dct_tower_t;

  // Crossing timing at the calibration stage
  typedef struct packed {
    logic running;
    logic [PHASE_W-1:0] phase;
    logic [BCN_W-1:0] bcn;
    logic [ORBIT_W-1:0] orbit;
  } dct_timing_t;

  // Crossing sideband carried with the data
  typedef struct packed {
    logic valid;
    logic [BCN_W-1:0] bcn;
    logic bc0;
    logic [ORBIT_W-1:0] orbit;
    logic bank;
    logic [LANES_MAX-1:0] lane_bad;
    logic mem_ue;
    logic playback;
  } dct_xing_t;

  // Banked scalar parameters, one copy per bank
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [LAYER_ET_W-1:0] eg_seed_thr;
    logic [RATIO_W-1:0] eg_he_ratio;
    logic [RATIO_W-1:0] eg_iso_ratio;
    logic [TOWER_ET_W-1:0] jet_seed_thr;
    logic [PU_FACTOR_W-1:0] pu_factor;
    logic [TOWER_ET_W-1:0] sum_tower_thr;
    logic [JET_ET_W-1:0] ht_thr;
    logic [PHI_OFFSET_W-1:0] phi_offset;
    logic [TOWER_ET_W-1:0] tau_seed_thr;
    logic [TAU_FLOOR_W-1:0] tau_iso_floor;
    logic [RATIO_W-1:0] tau_iso_ratio;
  } dct_params_t;

  localparam dct_params_t PARAMS_RESET = '{
      epoch: EPOCH_W'(0),
      eg_seed_thr: LAYER_ET_W'(4),
      eg_he_ratio: RATIO_W'('h10),
      eg_iso_ratio: RATIO_W'('h20),
      jet_seed_thr: TOWER_ET_W'(8),
      pu_factor: PU_FACTOR_W'('h60),
      sum_tower_thr: TOWER_ET_W'(1),
      ht_thr: JET_ET_W'(16),
      phi_offset: PHI_OFFSET_W'(0),
      tau_seed_thr: TOWER_ET_W'(8),
      tau_iso_floor: TAU_FLOOR_W'(8),
      tau_iso_ratio: RATIO_W'('h20)
  };

  // e/gamma candidate
  typedef struct packed {
    logic valid;
    logic fg;
    logic iso;
    logic [CORE_PHI_W-1:0] phi;
    logic [CORE_ETA_W-1:0] eta;
    logic [EG_ET_W-1:0] et;
  } dct_eg_cand_t;

  // Tau candidate, side 1 when the N strip was taken
  typedef struct packed {
    logic valid;
    logic side;
    logic iso;
    logic [CORE_PHI_W-1:0] phi;
    logic [CORE_ETA_W-1:0] eta;
    logic [TAU_ET_W-1:0] et;
  } dct_tau_cand_t;

  // Calibrated jet
  typedef struct packed {
    logic valid;
    logic [CORE_PHI_W-1:0] phi;
    logic [CORE_ETA_W-1:0] eta;
    logic [JET_ET_W-1:0] et;
  } dct_jet_t;

  // Energy sums
  typedef struct packed {
    logic [PHI_BIN_W-1:0] mht_phi;
    logic [SUM_W-1:0] mht;
    logic [PHI_BIN_W-1:0] met_phi;
    logic [SUM_W-1:0] met;
    logic [SUM_W-1:0] ht;
    logic [SUM_W-1:0] et;
  } dct_sums_t;

  // Table read port, datapath side
  typedef struct packed {
    logic en;
    logic bank;
    logic [TABLE_ROW_ADDR_W-1:0] row;
  } dct_tbl_rd_t;

  typedef struct packed {
    logic valid;
    logic ue;
    logic corrected;
    logic [ROW_DATA_W-1:0] data;
  } dct_tbl_rdata_t;

  // Shadow-side table request from the configuration unit
  typedef enum logic [2:0] {
    TBL_OP_READ = 3'd0,
    TBL_OP_WRITE = 3'd1,
    TBL_OP_ROW_CLEAR = 3'd2,
    TBL_OP_BANK_CLEAR = 3'd3,
    TBL_OP_WALK = 3'd4
  } dct_tbl_op_e;

  typedef struct packed {
    logic valid;
    dct_tbl_op_e op;
    logic table_jet;
    logic bank;
    logic in_use;
    logic [WINDOW_ROW_W-1:0] row;
    logic [WINDOW_WORD_W-1:0] word;
    logic [APB_DATA_W-1:0] wdata;
    logic [APB_STRB_W-1:0] strb;
  } dct_tbl_req_t;

  typedef struct packed {
    logic done;
    logic error;
    logic [APB_DATA_W-1:0] rdata;
  } dct_tbl_rsp_t;

  // Checksum walk result
  typedef struct packed {
    logic done;
    logic ue;
    logic [CHECKSUM_W-1:0] crc;
  } dct_walk_rsp_t;

  // Register port from dct_cfg to a unit that serves its own window. The
  // request is a one-cycle strobe, and the unit answers with a one-cycle done,
  // at the earliest in the cycle after the request.
  typedef struct packed {
    logic valid;
    logic write;
    logic [UNIT_WINDOW_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
    logic [APB_STRB_W-1:0] strb;
  } dct_reg_req_t;

  typedef struct packed {
    logic done;
    logic error;
    logic [APB_DATA_W-1:0] rdata;
  } dct_reg_rsp_t;

  // Configuration events, one-cycle strobes
  typedef struct packed {
    logic result_valid;
    dct_result_e result;
    logic apb_done;
    logic apb_slverr;
  } dct_cfg_event_t;

  // Spy events, one-cycle strobes
  typedef struct packed {
    logic triggered;
    logic frozen;
    logic playback_done;
    logic playback_error;
  } dct_spy_event_t;

  // Memory events for the monitor. A decoded read is a scrub read, an APB
  // read (apb, which includes every read of the maintenance decoder) or a
  // datapath read (neither). wb_dropped is an offer not taken, wb_discarded a
  // pending correction lost to a replacement or a write, and scrub_last the
  // scrub read of the last row of a position.
  typedef struct packed {
    logic cal_corrected;
    logic cal_ue;
    logic jet_corrected;
    logic jet_ue;
    logic bank;
    logic scrub;
    logic apb;
    logic scrub_last;
    logic wb_dropped;
    logic wb_discarded;
    logic wb_done;
  } dct_mem_event_t;

  // Output frame header, word 0 of both lanes
  typedef struct packed {
    logic [SYNC_MARKER_W-1:0] marker;
    logic bc0;
    logic [HEADER_SPARE_W-1:0] spare;
    logic [BCN_W-1:0] bcn;
    logic [EPOCH_W-1:0] epoch;
    logic [ORBIT_W-1:0] orbit;
    logic [HEADER_FLAGS_W-1:0] flags;
  } dct_out_header_t;

  // Output frame events, one-cycle strobes with the header word
  typedef struct packed {
    logic mem_ue;
    logic lane_bad;
  } dct_out_event_t;

endpackage
