// Bank tag of every parameter select of dct_egm at CORE 8
module dct_egm_tag_fv
  import dct_pkg::*;
  import dct_window_pkg::*;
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
  localparam int EG_SLOTS = CORE * CORE / 4;

  // Steps start in the cycle after row group first_step_group
  localparam int STEP_AT = first_step_group(CORE) + 1;
  localparam int DONE_AT = window_done(CORE) - CAL_ROW_DELAY;

  dct_timing_t                    lnk_all_timing;
  dct_tower_t   [        TPC-1:0] cal_all_row;
  logic                           cal_all_row_valid;
  logic         [ROW_GROUP_W-1:0] cal_all_row_index;
  dct_xing_t                      cal_all_xing;
  dct_eg_cand_t [   EG_SLOTS-1:0] egm_srt_cands;
  logic                           egm_srt_valid;
  dct_xing_t                      egm_srt_xing;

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

  dct_egm #(
      .CORE(CORE)
  ) u_egm (
      .clk              (clk),
      .rst_n            (rst_n),
      .cal_all_row      (cal_all_row),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_xing     (cal_all_xing),
      .cfg_all_params   (cfg_all_params),
      .egm_srt_cands    (egm_srt_cands),
      .egm_srt_valid    (egm_srt_valid),
      .egm_srt_xing     (egm_srt_xing)
  );

  // Seed threshold in stage 1
  dct_tag_fv #(
      .OFFSET (STEP_AT),
      .USES   (STEPS),
      .VALUE_W(1 + LAYER_ET_W)
  ) u_seed (
      .clk              (clk),
      .rst_n            (rst_n),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_bank     (cal_all_xing.bank),
      .stage_valid      (u_egm.step_active_s0),
      .stage_value      ({u_egm.step_tag_s0, u_egm.u_column.seed_threshold_s0}),
      .bank_value       ({1'b1, cfg_all_params[1].eg_seed_thr, 1'b0, cfg_all_params[0].eg_seed_thr})
  );

  // H/E and isolation ratios in stage 3
  dct_tag_fv #(
      .OFFSET (STEP_AT + 2),
      .USES   (STEPS),
      .VALUE_W(1 + 2 * RATIO_W)
  ) u_ratio (
      .clk(clk),
      .rst_n(rst_n),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_bank(cal_all_xing.bank),
      .stage_valid(u_egm.u_cand.step_valid_s2),
      .stage_value({u_egm.u_cand.step_tag_s2, u_egm.u_cand.he_ratio_s2, u_egm.u_cand.iso_ratio_s2}),
      .bank_value({
        1'b1,
        cfg_all_params[1].eg_he_ratio,
        cfg_all_params[1].eg_iso_ratio,
        1'b0,
        cfg_all_params[0].eg_he_ratio,
        cfg_all_params[0].eg_iso_ratio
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
      .stage_valid      (egm_srt_valid),
      .stage_value      (egm_srt_xing.bank),
      .bank_value       (2'b10)
  );

  // Both banks reach the sorter, and a crossing on each side of a swap runs its steps
  always_comb begin
    if (rst_n) begin
      cover (egm_srt_valid && egm_srt_xing.bank);
      cover (u_egm.step_active_s0 && u_egm.step_index_s0 == '0 && u_egm.u_cand.step_valid_s2 &&
             (u_egm.step_tag_s0 != u_egm.u_cand.step_tag_s2));
    end
  end

endmodule
