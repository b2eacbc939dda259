// Link ingest: lane alignment, frame checks, tower frame store and crossing timing.
// Every lane is deskewed into a common alignment register and checked frame by frame
// there. The verdict of word 8 zeroes a bad lane's towers as row group 0 is loaded,
// two cycles before phase 0, and the crossing's sideband is registered with it.
// The exchange repeater forwards the border core lanes from the ports, and in
// exchange mode the core lanes enter the deskew through its delay of HX_DELAY + HOP.
module dct_lnk
  import dct_pkg::*;
  import dct_lnk_pkg::*;
#(
    parameter  int CORE     = 16,
    localparam int LANES    = lane_count(CORE),
    localparam int TPC      = towers_per_cycle(CORE),
    localparam int HX_LANES = hx_lanes(CORE)
) (
    input logic clk,
    input logic rst_n,

    // Link lanes
    input logic [LANES-1:0]                  lane_valid,
    input logic [LANES-1:0][LANE_WORD_W-1:0] lane_data,

    // Memory and configuration
    input logic                mem_all_clear_done,
    input logic [   LANES-1:0] cfg_lnk_lane_mask,
    input logic [   BCN_W-1:0] cfg_lnk_orbit_len,
    input logic [ ORBIT_W-1:0] cfg_lnk_orbit_preset,
    input logic                cfg_lnk_resync,
    input logic                cfg_lnk_force_lock,
    input logic [ HX_DIRS-1:0] cfg_lnk_hx_tx_en,
    input logic [ HX_DIRS-1:0] cfg_lnk_hx_rx_en,
    input logic [HX_HOP_W-1:0] cfg_lnk_hx_hop,

    // Exchange outputs
    output logic [HX_LANES-1:0]                  hx_valid,
    output logic [HX_LANES-1:0][LANE_WORD_W-1:0] hx_data,

    // Datapath
    output dct_timing_t              lnk_all_timing,
    output dct_raw_tower_t [TPC-1:0] lnk_cal_towers,
    output logic           [TPC-1:0] lnk_cal_bad,
    output dct_xing_t                lnk_cal_xing,

    // Crossing issued at the next phase 0, for the CAL read and the swap decision
    output logic               lnk_cal_issue,
    output logic               lnk_cfg_issue_bc0,
    output logic [ORBIT_W-1:0] lnk_cfg_issue_orbit,

    // Status
    output logic                       lnk_cfg_locked,
    output logic                       lnk_cfg_seeking,
    output logic                       lnk_cfg_force_pending,
    output logic                       lnk_cfg_exchange,
    output logic           [LANES-1:0] lnk_cfg_aligned,
    output logic           [LANES-1:0] lnk_mon_lane_error,
    output dct_lnk_check_t [LANES-1:0] lnk_mon_lane_check,
    output logic           [LANES-1:0] lnk_mon_lane_lost,
    output dct_lnk_err_t               lnk_mon_errors,

    // Spy tap at the alignment register, and playback words for it
    output logic [       LANES-1:0]                  lnk_spy_valid_s1,
    output logic [       LANES-1:0][LANE_WORD_W-1:0] lnk_spy_data_s1,
    output logic [WORD_INDEX_W-1:0]                  lnk_spy_word_s1,
    output logic [       BCN_W-1:0]                  lnk_spy_bcn_s1,
    input  logic [       LANES-1:0]                  spy_lnk_play_enable,
    input  logic [       LANES-1:0]                  spy_lnk_play_valid,
    input  logic [       LANES-1:0][LANE_WORD_W-1:0] spy_lnk_play_data,
    input  logic                                     spy_lnk_playback_s1
);

  if (CORE != 8 && CORE != 16) begin : g_core_error
    $error("dct_lnk: CORE must be 8 or 16");
  end

  // Lane words count from a fixed cycle after the post-reset clear, the one after a
  // transfer that waited for the clear completes. Earlier words open no lock event
  // and never enter the deskew line.
  logic [LANE_START_DELAY-1:0] clear_done_q;
  logic                        lanes_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_done_q <= '0;
    end else if (!lanes_ready) begin
      clear_done_q <= {clear_done_q[LANE_START_DELAY-2:0], mem_all_clear_done};
    end
  end

  assign lanes_ready = clear_done_q[LANE_START_DELAY-1];

  // Exchange repeater and core-lane delay
  localparam int CORE_LANES = (CORE / LANE_PATCH) * (CORE / LANE_PATCH);

  logic [CORE_LANES-1:0] hx_lane_core_valid;
  logic [CORE_LANES-1:0][LANE_WORD_W-1:0] hx_lane_core_data;
  logic align_lnk_exchange;
  logic [HX_HOP_W-1:0] align_hx_hop;

  dct_lnk_hx #(
      .CORE(CORE)
  ) u_hx (
      .clk               (clk),
      .rst_n             (rst_n),
      .lane_valid        (lane_valid),
      .lane_data         (lane_data),
      .cfg_hx_tx_en      (cfg_lnk_hx_tx_en),
      .align_hx_hop      (align_hx_hop),
      .hx_valid          (hx_valid),
      .hx_data           (hx_data),
      .hx_lane_core_valid(hx_lane_core_valid),
      .hx_lane_core_data (hx_lane_core_data)
  );

  // Deskew inputs: a core lane takes the delayed word in exchange mode
  localparam int CORE_PATCHES = CORE / LANE_PATCH;
  localparam int GRID_PATCHES = grid_edge(CORE) / LANE_PATCH;

  logic [LANES-1:0] deskew_valid_s0;
  logic [LANES-1:0][LANE_WORD_W-1:0] deskew_data_s0;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_deskew
    if (hx_lane_dir(CORE, lane) == HX_DIR_NONE) begin : g_core
      localparam int CoreLane = (lane / GRID_PATCHES - 1) * CORE_PATCHES + lane % GRID_PATCHES - 1;

      assign deskew_valid_s0[lane] = align_lnk_exchange ? hx_lane_core_valid[CoreLane]
          : lane_valid[lane];
      assign deskew_data_s0[lane] = align_lnk_exchange ? hx_lane_core_data[CoreLane]
          : lane_data[lane];
    end else begin : g_halo
      assign deskew_valid_s0[lane] = lane_valid[lane];
      assign deskew_data_s0[lane]  = lane_data[lane];
    end
  end

  // Lanes
  logic           [       LANES-1:0]                lane_align_bc0_s0;
  logic           [       LANES-1:0][PAYLOAD_W-1:0] lane_store_payload;
  logic           [       LANES-1:0]                lane_store_bad_s1;
  dct_lnk_check_t [       LANES-1:0]                lane_lnk_check_s1;
  logic           [       LANES-1:0]                lane_lnk_aligned;
  logic           [       LANES-1:0]                lane_lnk_error;
  logic           [       LANES-1:0]                lane_lnk_lost;
  logic           [       LANES-1:0]                lane_lnk_relocked;

  // Aligner
  logic                                             align_all_locked;
  logic                                             align_lane_lock;
  logic           [       LANES-1:0][    TAP_W-1:0] align_lane_lock_tap;
  logic           [       LANES-1:0]                align_lane_lock_aligned;
  logic           [WORD_INDEX_W-1:0]                align_timing_lock_word;

  // Timing
  logic           [WORD_INDEX_W-1:0]                timing_lane_word_s1;
  logic           [       BCN_W-1:0]                timing_lane_bcn_s1;
  logic           [     ORBIT_W-1:0]                timing_lnk_orbit_s1;
  logic                                             timing_lane_relock;
  logic                                             timing_lane_check;
  logic           [     PHASE_W-1:0]                timing_lnk_phase;
  logic                                             timing_lnk_slot_start;
  logic                                             timing_lnk_issue;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int Direction = hx_lane_dir(CORE, lane);

    logic lane_rx_en;

    if (Direction == HX_DIR_NONE) begin : g_core
      assign lane_rx_en = 1'b0;
    end else begin : g_halo
      assign lane_rx_en = cfg_lnk_hx_rx_en[Direction];
    end

    dct_lnk_lane #(
        .CORE   (CORE),
        .LANE_ID(lane)
    ) u_lane (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .lane_valid_s0          (deskew_valid_s0[lane]),
        .lane_data_s0           (deskew_data_s0[lane]),
        .lnk_lane_enable        (lanes_ready),
        .cfg_lane_mask          (cfg_lnk_lane_mask[lane]),
        .timing_lane_word_s1    (timing_lane_word_s1),
        .timing_lane_bcn_s1     (timing_lane_bcn_s1),
        .timing_lane_relock     (timing_lane_relock),
        .timing_lane_check      (timing_lane_check),
        .align_lane_lock        (align_lane_lock),
        .align_lane_lock_tap    (align_lane_lock_tap[lane]),
        .align_lane_lock_aligned(align_lane_lock_aligned[lane]),
        .align_lane_unlock      (cfg_lnk_resync),
        .align_lane_exchange    (align_lnk_exchange),
        .cfg_lane_rx_en         (lane_rx_en),
        .spy_lane_play_enable   (spy_lnk_play_enable[lane]),
        .spy_lane_play_valid    (spy_lnk_play_valid[lane]),
        .spy_lane_play_data     (spy_lnk_play_data[lane]),
        .lane_spy_valid_s1      (lnk_spy_valid_s1[lane]),
        .lane_spy_data_s1       (lnk_spy_data_s1[lane]),
        .lane_align_bc0_s0      (lane_align_bc0_s0[lane]),
        .lane_store_payload     (lane_store_payload[lane]),
        .lane_store_bad_s1      (lane_store_bad_s1[lane]),
        .lane_lnk_check_s1      (lane_lnk_check_s1[lane]),
        .lane_lnk_aligned       (lane_lnk_aligned[lane]),
        .lane_lnk_error         (lane_lnk_error[lane]),
        .lane_lnk_lost          (lane_lnk_lost[lane]),
        .lane_lnk_relocked      (lane_lnk_relocked[lane])
    );
  end

  dct_lnk_align #(
      .LANES(LANES)
  ) u_align (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .lnk_align_ready        (lanes_ready),
      .lane_align_bc0_s0      (lane_align_bc0_s0),
      .cfg_lnk_lane_mask      (cfg_lnk_lane_mask),
      .cfg_lnk_resync         (cfg_lnk_resync),
      .cfg_lnk_force_lock     (cfg_lnk_force_lock),
      .timing_align_issue     (timing_lnk_issue),
      .cfg_lnk_hx_rx_en       (cfg_lnk_hx_rx_en),
      .cfg_lnk_hx_hop         (cfg_lnk_hx_hop),
      .align_all_locked       (align_all_locked),
      .align_cfg_seeking      (lnk_cfg_seeking),
      .align_cfg_force_pending(lnk_cfg_force_pending),
      .align_lane_lock        (align_lane_lock),
      .align_lane_lock_tap    (align_lane_lock_tap),
      .align_lane_lock_aligned(align_lane_lock_aligned),
      .align_timing_lock_word (align_timing_lock_word),
      .align_lnk_exchange     (align_lnk_exchange),
      .align_cfg_exchange     (lnk_cfg_exchange),
      .align_hx_hop           (align_hx_hop)
  );

  dct_lnk_timing u_timing (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mem_all_clear_done    (mem_all_clear_done),
      .align_all_locked      (align_all_locked),
      .align_timing_lock     (align_lane_lock),
      .align_timing_lock_word(align_timing_lock_word),
      .cfg_lnk_resync        (cfg_lnk_resync),
      .cfg_lnk_orbit_len     (cfg_lnk_orbit_len),
      .cfg_lnk_orbit_preset  (cfg_lnk_orbit_preset),
      .timing_lane_word_s1   (timing_lane_word_s1),
      .timing_lane_bcn_s1    (timing_lane_bcn_s1),
      .timing_lnk_orbit_s1   (timing_lnk_orbit_s1),
      .timing_lane_relock    (timing_lane_relock),
      .timing_lane_check     (timing_lane_check),
      .timing_lnk_phase      (timing_lnk_phase),
      .timing_lnk_slot_start (timing_lnk_slot_start),
      .timing_lnk_issue      (timing_lnk_issue),
      .lnk_all_timing        (lnk_all_timing)
  );

  dct_lnk_store #(
      .CORE(CORE)
  ) u_store (
      .clk               (clk),
      .lane_store_payload(lane_store_payload),
      .lane_store_bad_s1 (lane_store_bad_s1),
      .timing_store_phase(timing_lnk_phase),
      .store_cal_towers  (lnk_cal_towers),
      .store_cal_bad     (lnk_cal_bad)
  );

  // Crossing sideband, loaded with group 0
  dct_xing_t xing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xing_q <= '0;
    end else if (timing_lnk_slot_start) begin
      xing_q.valid <= timing_lnk_issue;
      xing_q.bcn <= timing_lane_bcn_s1;
      xing_q.bc0 <= timing_lane_bcn_s1 == '0;
      xing_q.orbit <= timing_lnk_orbit_s1;
      xing_q.bank <= 1'b0;
      xing_q.lane_bad <= '0;
      xing_q.lane_bad[LANES-1:0] <= lane_store_bad_s1;
      xing_q.mem_ue <= 1'b0;
      xing_q.playback <= spy_lnk_playback_s1;
    end
  end

  assign lnk_cal_xing = xing_q;
  assign lnk_spy_word_s1 = timing_lane_word_s1;
  assign lnk_spy_bcn_s1 = timing_lane_bcn_s1;

  // Error report of a checked crossing, one cycle in its phase 0
  dct_lnk_err_t errors_next;
  dct_lnk_err_t errors_q;
  logic [LANES-1:0] lane_error_q;
  dct_lnk_check_t [LANES-1:0] lane_check_next;
  dct_lnk_check_t [LANES-1:0] lane_check_q;
  logic [LANES-1:0] lane_lost_q;

  always_comb begin
    errors_next = '0;
    errors_next.valid = timing_lane_check;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_lnk_error[lane]) begin
        errors_next.kinds = errors_next.kinds | lane_lnk_check_s1[lane];
      end
    end
    errors_next.lane_lost = |lane_lnk_lost;
    errors_next.lane_relocked = |lane_lnk_relocked;
  end

  // Failed checks per lane, only for checked bad frames
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_check_next[lane] = lane_lnk_error[lane] ? lane_lnk_check_s1[lane] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      errors_q <= '0;
      lane_error_q <= '0;
      lane_check_q <= '0;
      lane_lost_q <= '0;
    end else if (timing_lane_check || timing_lane_relock || errors_q.valid
        || errors_q.lane_relocked) begin
      errors_q <= errors_next;
      lane_error_q <= lane_lnk_error;
      lane_check_q <= lane_check_next;
      lane_lost_q <= lane_lnk_lost;
    end
  end

  assign lnk_cal_issue = timing_lnk_issue;
  assign lnk_cfg_issue_bc0 = timing_lnk_issue && (timing_lane_bcn_s1 == '0);
  assign lnk_cfg_issue_orbit = timing_lnk_orbit_s1;

  assign lnk_cfg_locked = align_all_locked;
  assign lnk_cfg_aligned = lane_lnk_aligned;
  assign lnk_mon_lane_error = lane_error_q;
  assign lnk_mon_lane_check = lane_check_q;
  assign lnk_mon_lane_lost = lane_lost_q;
  assign lnk_mon_errors = errors_q;

endmodule
