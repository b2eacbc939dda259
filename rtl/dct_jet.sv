// Jet finder. Calibrated row groups fill a line buffer of eta strips, then the core is
// walked two rows a cycle for the 9x9 local maximum, the 9x9 sum and the donut pile-up.
// The surviving seed of every 4x4 block is calibrated through the JET table, whose two
// positions are read once per data phase, and the crossing's 16 slots leave together.
module dct_jet
  import dct_pkg::*;
  import dct_mem_pkg::JET_POSITIONS;
#(
    parameter  int CORE      = 16,
    localparam int GRID      = grid_edge(CORE),
    localparam int TPC       = towers_per_cycle(CORE),
    localparam int JET_SLOTS = CORE * CORE / 16
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  dct_timing_t                        lnk_all_timing,
    input  dct_tower_t     [          TPC-1:0] cal_all_row,
    input  logic                               cal_all_row_valid,
    input  logic           [  ROW_GROUP_W-1:0] cal_all_row_index,
    input  dct_xing_t                          cal_all_xing,
    input  dct_params_t    [        BANKS-1:0] cfg_all_params,
    output dct_tbl_rd_t    [JET_POSITIONS-1:0] jet_mem_rd,
    input  dct_tbl_rdata_t [JET_POSITIONS-1:0] mem_jet_rdata,
    output dct_jet_t       [    JET_SLOTS-1:0] jet_all_jets,
    output logic                               jet_all_valid,
    output dct_xing_t                          jet_all_xing
);

  localparam int PAIR_ROWS = 2;
  localparam int PAIRS = CORE / 2;
  localparam int PAIR_W = $clog2(PAIRS);
  localparam int BLOCK_COLS = CORE / 4;
  localparam int WINDOW_ROWS = 12;
  localparam int INNER_ROWS = 10;

  if (CORE != 8 && CORE != 16) begin : g_core_error
    $error("dct_jet: CORE must be 8 or 16");
  end

  // Line buffer and pair walk
  logic strip_all_valid_p0;
  logic strip_all_bank_p0;
  logic [PAIR_W-1:0] strip_all_pair_p0;
  logic [WINDOW_ROWS-1:0][CORE-1:0][JET_STRIP_W-1:0] strip_pile_sum_p0;
  logic [INNER_ROWS-1:0][GRID-1:0][TOWER_ET_W-1:0] strip_all_tower_p0;
  logic [INNER_ROWS-1:0][CORE-1:0][TOWER_ET_W-1:0] strip_seed_max_p0;

  dct_jet_strip #(
      .CORE(CORE)
  ) u_strip (
      .clk               (clk),
      .rst_n             (rst_n),
      .cal_all_row       (cal_all_row),
      .cal_all_row_valid (cal_all_row_valid),
      .cal_all_row_index (cal_all_row_index),
      .cal_strip_bank    (cal_all_xing.bank),
      .strip_all_valid_p0(strip_all_valid_p0),
      .strip_all_bank_p0 (strip_all_bank_p0),
      .strip_all_pair_p0 (strip_all_pair_p0),
      .strip_pile_sum_p0 (strip_pile_sum_p0),
      .strip_all_tower_p0(strip_all_tower_p0),
      .strip_seed_max_p0 (strip_seed_max_p0)
  );

  // Local maxima
  logic [PAIR_ROWS-1:0][CORE-1:0] seed_pile_seed_p2;

  dct_jet_seed #(
      .CORE(CORE)
  ) u_seed (
      .clk               (clk),
      .rst_n             (rst_n),
      .strip_all_valid_p0(strip_all_valid_p0),
      .strip_all_bank_p0 (strip_all_bank_p0),
      .strip_all_tower_p0(strip_all_tower_p0),
      .strip_seed_max_p0 (strip_seed_max_p0),
      .cfg_all_params    (cfg_all_params),
      .seed_pile_seed_p2 (seed_pile_seed_p2)
  );

  // Sums and pile-up
  logic pile_calib_valid_p6;
  logic [PAIR_W-1:0] pile_calib_pair_p6;
  logic [BLOCK_COLS-1:0] pile_calib_seed_p6;
  logic [BLOCK_COLS-1:0][JET_RAW_W-1:0] pile_calib_et_p6;
  logic [BLOCK_COLS-1:0][JET_CODE_W-1:0] pile_calib_code_p6;
  logic [BLOCK_COLS-1:0][CORE_ETA_W-1:0] pile_calib_eta_p6;
  logic [BLOCK_COLS-1:0][CORE_PHI_W-1:0] pile_calib_phi_p6;

  dct_jet_pileup #(
      .CORE(CORE)
  ) u_pileup (
      .clk                (clk),
      .rst_n              (rst_n),
      .strip_all_valid_p0 (strip_all_valid_p0),
      .strip_all_bank_p0  (strip_all_bank_p0),
      .strip_all_pair_p0  (strip_all_pair_p0),
      .strip_pile_sum_p0  (strip_pile_sum_p0),
      .strip_all_tower_p0 (strip_all_tower_p0),
      .seed_pile_seed_p2  (seed_pile_seed_p2),
      .cfg_all_params     (cfg_all_params),
      .pile_calib_valid_p6(pile_calib_valid_p6),
      .pile_calib_pair_p6 (pile_calib_pair_p6),
      .pile_calib_seed_p6 (pile_calib_seed_p6),
      .pile_calib_et_p6   (pile_calib_et_p6),
      .pile_calib_code_p6 (pile_calib_code_p6),
      .pile_calib_eta_p6  (pile_calib_eta_p6),
      .pile_calib_phi_p6  (pile_calib_phi_p6)
  );

  // Crossing sideband
  // MEM_UE is final with row group 7, and the next crossing's group 7 arrives before our
  // last pair is through, so the sideband moves on when the last pair enters the window.
  dct_xing_t jet_jet_xing_rows;
  dct_xing_t jet_calib_xing;
  logic xing_capture;
  logic xing_advance;

  assign xing_capture = cal_all_row_valid && cal_all_row_index == LAST_ROW_GROUP;
  assign xing_advance = strip_all_valid_p0 && strip_all_pair_p0 == PAIR_W'(PAIRS - 1);

  always_ff @(posedge clk) begin
    if (xing_capture) begin
      jet_jet_xing_rows <= cal_all_xing;
    end
  end

  always_ff @(posedge clk) begin
    if (xing_advance) begin
      jet_calib_xing <= jet_jet_xing_rows;
    end
  end

  // Only the phase of the timing is needed here
  logic unused_timing;

  assign unused_timing = ^{lnk_all_timing.running, lnk_all_timing.bcn, lnk_all_timing.orbit};

  // Slots and calibration
  dct_jet_calib #(
      .CORE(CORE)
  ) u_calib (
      .clk                (clk),
      .rst_n              (rst_n),
      .lnk_calib_phase    (lnk_all_timing.phase),
      .jet_calib_xing     (jet_calib_xing),
      .pile_calib_valid_p6(pile_calib_valid_p6),
      .pile_calib_pair_p6 (pile_calib_pair_p6),
      .pile_calib_seed_p6 (pile_calib_seed_p6),
      .pile_calib_et_p6   (pile_calib_et_p6),
      .pile_calib_code_p6 (pile_calib_code_p6),
      .pile_calib_eta_p6  (pile_calib_eta_p6),
      .pile_calib_phi_p6  (pile_calib_phi_p6),
      .jet_mem_rd         (jet_mem_rd),
      .mem_jet_rdata      (mem_jet_rdata),
      .jet_all_jets       (jet_all_jets),
      .jet_all_valid      (jet_all_valid),
      .jet_all_xing       (jet_all_xing)
  );

endmodule
