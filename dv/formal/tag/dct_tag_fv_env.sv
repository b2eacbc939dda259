// Crossing timing and dct_cal (towers and table data tied to zero) for the bank tag
// proofs, with a free active bank
module dct_tag_fv_env
  import dct_pkg::*;
#(
    parameter  int CORE = 8,
    localparam int GRID = grid_edge(CORE),
    localparam int TPC  = towers_per_cycle(CORE),
    localparam int POS  = GRID * GRID / 32
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          fv_phase_hold,
    input  logic                          fv_issue,
    input  logic                          cfg_cal_bank,
    output dct_timing_t                   lnk_all_timing,
    output dct_tower_t  [        TPC-1:0] cal_all_row,
    output logic                          cal_all_row_valid,
    output logic        [ROW_GROUP_W-1:0] cal_all_row_index,
    output dct_xing_t                     cal_all_xing
);

  localparam int IDLE_CYCLES = sum_done(CORE) + 1;
  localparam int IDLE_W = $clog2(IDLE_CYCLES + 1);

  // Start in reset
  logic fv_started = 1'b0;
  always_ff @(posedge clk) fv_started <= 1'b1;
  always_comb if (!fv_started) assume (!rst_n);

  // Crossing timing as dct_lnk_timing makes it. Phase 8 may hold only at a lock, and
  // dct_lnk_align seeks a lock only after its drain of more than IDLE_CYCLES cycles
  // without an issued crossing, so every unit is empty by then.
  logic               fv_slot_start;
  logic               fv_issue_now;
  logic [PHASE_W-1:0] fv_phase_q;
  logic               fv_running_q;
  logic [ IDLE_W-1:0] fv_idle_q;

  assign fv_slot_start = (fv_phase_q == MAINT_PHASE) && !fv_phase_hold;
  assign fv_issue_now  = fv_slot_start && fv_issue;

  always_comb begin
    if (fv_phase_q == MAINT_PHASE && fv_phase_hold) begin
      assume (fv_idle_q == IDLE_W'(IDLE_CYCLES));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_phase_q   <= MAINT_PHASE;
      fv_running_q <= 1'b0;
      fv_idle_q    <= IDLE_W'(IDLE_CYCLES);
    end else begin
      if (fv_phase_q != MAINT_PHASE) begin
        fv_phase_q <= fv_phase_q + 1'b1;
      end else if (fv_slot_start) begin
        fv_phase_q <= '0;
      end
      if (fv_slot_start) begin
        fv_running_q <= fv_issue_now;
      end
      if (fv_issue_now) begin
        fv_idle_q <= '0;
      end else if (fv_idle_q != IDLE_W'(IDLE_CYCLES)) begin
        fv_idle_q <= fv_idle_q + 1'b1;
      end
    end
  end

  assign lnk_all_timing.running = fv_running_q;
  assign lnk_all_timing.phase   = fv_phase_q;
  assign lnk_all_timing.bcn     = '0;
  assign lnk_all_timing.orbit   = '0;

  // Calibration with the datapath abstracted away
  dct_xing_t             lnk_cal_xing;
  dct_tbl_rd_t           cal_mem_rd;
  dct_tower_t  [TPC-1:0] cal_row;

  always_comb begin
    lnk_cal_xing       = '0;
    lnk_cal_xing.valid = lnk_all_timing.running;
  end

  dct_cal #(
      .CORE(CORE)
  ) u_cal (
      .clk              (clk),
      .rst_n            (rst_n),
      .lnk_all_timing   (lnk_all_timing),
      .lnk_cal_towers   ('0),
      .lnk_cal_bad      ('0),
      .lnk_cal_xing     (lnk_cal_xing),
      .lnk_cal_issue    (fv_issue_now),
      .cfg_cal_bank     (cfg_cal_bank),
      .cal_mem_rd       (cal_mem_rd),
      .mem_cal_rdata    ({POS{dct_tbl_rdata_t'('0)}}),
      .cal_all_row      (cal_row),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_xing     (cal_all_xing)
  );

  // The row register of dct_cal has no reset and would start from any value, so the
  // units get the zero towers directly
  assign cal_all_row = '0;

  logic unused_cal;
  assign unused_cal = ^{cal_mem_rd, cal_row};

endmodule
