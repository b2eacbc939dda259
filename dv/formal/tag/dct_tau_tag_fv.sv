// Bank tag of every parameter select of dct_tau at CORE 8
module dct_tau_tag_fv
  import dct_pkg::*;
  import dct_window_pkg::*;
  import dct_tau_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    fv_phase_hold,
    input logic                    fv_issue,
    input logic                    cfg_cal_bank,
    input dct_params_t [BANKS-1:0] cfg_all_params
);

  localparam int CORE = 8;
  localparam int TPC = towers_per_cycle(CORE);
  localparam int TAU_SLOTS = CORE * CORE / 4;

  // Steps start in the cycle after row group first_step_group
  localparam int STEP_AT = first_step_group(CORE) + 1;
  localparam int DONE_AT = window_done(CORE) - CAL_ROW_DELAY;

  dct_timing_t                     lnk_all_timing;
  dct_tower_t    [        TPC-1:0] cal_all_row;
  logic                            cal_all_row_valid;
  logic          [ROW_GROUP_W-1:0] cal_all_row_index;
  dct_xing_t                       cal_all_xing;
  dct_tau_cand_t [  TAU_SLOTS-1:0] tau_srt_cands;
  logic                            tau_srt_valid;
  dct_xing_t                       tau_srt_xing;

  dct_tag_fv_env #(
      .CORE(CORE)
  ) u_env (
      .clk              (clk),
      .rst_n            (rst_n),
      .fv_phase_hold    (fv_phase_hold),
      .fv_issue         (fv_issue),
      .cfg_cal_bank     (cfg_cal_bank),
      .lnk_all_timing   (lnk_all_timing),
      .cal_all_row      (cal_all_row),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_xing     (cal_all_xing)
  );

  dct_tau #(
      .CORE(CORE)
  ) u_tau (
      .clk              (clk),
      .rst_n            (rst_n),
      .cal_all_row      (cal_all_row),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_xing     (cal_all_xing),
      .cfg_all_params   (cfg_all_params),
      .tau_srt_cands    (tau_srt_cands),
      .tau_srt_valid    (tau_srt_valid),
      .tau_srt_xing     (tau_srt_xing)
  );

  // Seed threshold in stage 1
  dct_tag_fv #(
      .OFFSET (STEP_AT),
      .USES   (STEPS),
      .VALUE_W(1 + TOWER_ET_W)
  ) u_seed (
      .clk(clk),
      .rst_n(rst_n),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_bank(cal_all_xing.bank),
      .stage_valid(u_tau.step_active_s0),
      .stage_value({u_tau.step_tag_s0, u_tau.u_column.seed_threshold_s0}),
      .bank_value({1'b1, cfg_all_params[1].tau_seed_thr, 1'b0, cfg_all_params[0].tau_seed_thr})
  );

  // Isolation parameters, selected in stage 2 and registered for stage 3
  dct_tag_fv #(
      .OFFSET(STEP_AT + 1),
      .USES  (STEPS)
  ) u_isolation_select (
      .clk              (clk),
      .rst_n            (rst_n),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_bank     (cal_all_xing.bank),
      .stage_valid      (u_tau.column_cand_valid_s1),
      .stage_value      (u_tau.column_cand_tag_s1),
      .bank_value       (2'b10)
  );

  dct_tag_fv #(
      .OFFSET   (STEP_AT + 2),
      .USES     (STEPS),
      .VALUE_W  (TAU_SCALE_W + TAU_FLOOR_W),
      .VALUE_LAG(1)
  ) u_isolation (
      .clk(clk),
      .rst_n(rst_n),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_bank(cal_all_xing.bank),
      .stage_valid(u_tau.u_cand.step_valid_s2),
      .stage_value({u_tau.u_cand.iso_scale_s2, u_tau.u_cand.iso_floor_s2}),
      .bank_value({
        TAU_SCALE_W'(1 << RATIO_FRAC) + TAU_SCALE_W'(cfg_all_params[1].tau_iso_ratio),
        cfg_all_params[1].tau_iso_floor,
        TAU_SCALE_W'(1 << RATIO_FRAC) + TAU_SCALE_W'(cfg_all_params[0].tau_iso_ratio),
        cfg_all_params[0].tau_iso_floor
      })
  );

  // Sideband handed to the sorter
  dct_tag_fv #(
      .OFFSET(DONE_AT)
  ) u_output (
      .clk              (clk),
      .rst_n            (rst_n),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_bank     (cal_all_xing.bank),
      .stage_valid      (tau_srt_valid),
      .stage_value      (tau_srt_xing.bank),
      .bank_value       (2'b10)
  );

  // Both banks reach the sorter, and a crossing on each side of a swap runs its steps
  logic fv_tag_s2_q;

  always_ff @(posedge clk) begin
    fv_tag_s2_q <= u_tau.column_cand_tag_s1;
  end

  always_comb begin
    if (rst_n) begin
      cover (tau_srt_valid && tau_srt_xing.bank);
      cover (u_tau.step_active_s0 && u_tau.step_index_s0 == '0 && u_tau.u_cand.step_valid_s2 &&
             (u_tau.step_tag_s0 != fv_tag_s2_q));
    end
  end

endmodule
