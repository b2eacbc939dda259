// Bank tag of every parameter select of dct_sum at CORE 8, and the MET result that
// each crossing's jets meet
module dct_sum_tag_fv
  import dct_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    fv_phase_hold,
    input logic                    fv_issue,
    input logic                    cfg_cal_bank,
    input dct_params_t [BANKS-1:0] cfg_all_params,
    input dct_xing_t               fv_jet_xing
);

  localparam int CORE = 8;
  localparam int TPC = towers_per_cycle(CORE);
  localparam int JET_SLOTS = CORE * CORE / 16;

  // The MET result leaves the CORDIC after the five stages of the MET path and the 11
  // of the CORDIC, counted from the last row group. Then come the jets and the sums.
  localparam int MET_STAGES = 5;
  localparam int CORDIC_LATENCY = 11;
  localparam int MET_AT = ROW_GROUPS - 1 + MET_STAGES + CORDIC_LATENCY;
  localparam int JETS_AT = jet_done(CORE) - CAL_ROW_DELAY;
  localparam int DONE_AT = sum_done(CORE) - CAL_ROW_DELAY;
  localparam int MET_TO_DONE = DONE_AT - MET_AT;

  dct_timing_t                   lnk_all_timing;
  dct_tower_t  [        TPC-1:0] cal_all_row;
  logic                          cal_all_row_valid;
  logic        [ROW_GROUP_W-1:0] cal_all_row_index;
  dct_xing_t                     cal_all_xing;
  logic                          jet_all_valid;
  dct_xing_t                     jet_all_xing;
  dct_sums_t                     sum_out_sums;
  logic                          sum_out_valid;
  dct_xing_t                     sum_out_xing;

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

  // Jets as the jet proof shows dct_jet sends them: JETS_AT cycles after row group 0,
  // with the crossing's tag. Their slots are empty, and the rest of the sideband is free.
  logic [JETS_AT:1] fv_start_q;
  logic [JETS_AT:1] fv_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_start_q <= '0;
      fv_bank_q  <= '0;
    end else begin
      fv_start_q <= {fv_start_q[JETS_AT-1:1], cal_all_row_valid && (cal_all_row_index == '0)};
      fv_bank_q  <= {fv_bank_q[JETS_AT-1:1], cal_all_xing.bank};
    end
  end

  assign jet_all_valid = fv_start_q[JETS_AT];

  always_comb begin
    jet_all_xing = fv_jet_xing;
    jet_all_xing.bank = fv_bank_q[JETS_AT];
  end

  dct_sum #(
      .CORE(CORE)
  ) u_sum (
      .clk              (clk),
      .rst_n            (rst_n),
      .cal_all_row      (cal_all_row),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_xing     (cal_all_xing),
      .jet_all_jets     ('0),
      .jet_all_valid    (jet_all_valid),
      .jet_all_xing     (jet_all_xing),
      .cfg_all_params   (cfg_all_params),
      .sum_out_sums     (sum_out_sums),
      .sum_out_valid    (sum_out_valid),
      .sum_out_xing     (sum_out_xing)
  );

  // Tower threshold and phi offset of the MET path
  dct_tag_fv #(
      .USES   (ROW_GROUPS),
      .VALUE_W(1 + TOWER_ET_W + PHI_OFFSET_W)
  ) u_rows (
      .clk(clk),
      .rst_n(rst_n),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_bank(cal_all_xing.bank),
      .stage_valid(cal_all_row_valid),
      .stage_value({cal_all_xing.bank, u_sum.row_threshold, u_sum.row_offset}),
      .bank_value({
        1'b1,
        cfg_all_params[1].sum_tower_thr,
        cfg_all_params[1].phi_offset,
        1'b0,
        cfg_all_params[0].sum_tower_thr,
        cfg_all_params[0].phi_offset
      })
  );

  // HT threshold and phi offset of the MHT path
  dct_tag_fv #(
      .OFFSET (JETS_AT),
      .VALUE_W(1 + JET_ET_W + PHI_OFFSET_W)
  ) u_jets (
      .clk(clk),
      .rst_n(rst_n),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_bank(cal_all_xing.bank),
      .stage_valid(jet_all_valid),
      .stage_value({jet_all_xing.bank, u_sum.jet_threshold, u_sum.jet_offset}),
      .bank_value({
        1'b1,
        cfg_all_params[1].ht_thr,
        cfg_all_params[1].phi_offset,
        1'b0,
        cfg_all_params[0].ht_thr,
        cfg_all_params[0].phi_offset
      })
  );

  // MET result on schedule, then the sums with the crossing's tag
  dct_tag_fv #(
      .OFFSET(MET_AT)
  ) u_met (
      .clk              (clk),
      .rst_n            (rst_n),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_bank     (cal_all_xing.bank),
      .stage_valid      (u_sum.cordic_sum_met_valid),
      .stage_value      (1'b0),
      .bank_value       (2'b00)
  );

  dct_tag_fv #(
      .OFFSET(DONE_AT)
  ) u_output (
      .clk              (clk),
      .rst_n            (rst_n),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_bank     (cal_all_xing.bank),
      .stage_valid      (sum_out_valid),
      .stage_value      (sum_out_xing.bank),
      .bank_value       (2'b10)
  );

  // The MET CORDIC outputs are cut in the script, so its result is free. The sums of a
  // crossing must carry the result of its own rows.
  localparam int MET_W = 2 * SUM_W + PHI_BIN_W;
  logic [MET_W-1:0] fv_met;
  logic [MET_TO_DONE:1][MET_W-1:0] fv_met_q;

  assign fv_met = {u_sum.cordic_sum_met_et, u_sum.cordic_sum_met, u_sum.cordic_sum_met_phi};

  always_ff @(posedge clk) begin
    fv_met_q <= {fv_met_q[MET_TO_DONE-1:1], fv_met};
  end

  always_comb begin
    if (rst_n && sum_out_valid) begin
      assert ({sum_out_sums.et, sum_out_sums.met, sum_out_sums.met_phi} == fv_met_q[MET_TO_DONE]);
    end
  end

  // A MET result, and the jets of one crossing beside the rows of a later one from the
  // other bank
  always_comb begin
    if (rst_n) begin
      cover (u_sum.cordic_sum_met_valid);
      cover (jet_all_valid && cal_all_row_valid && (jet_all_xing.bank != cal_all_xing.bank));
    end
  end

endmodule
