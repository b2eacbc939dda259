// Bank tag of every parameter select and JET read of dct_jet at CORE 8
module dct_jet_tag_fv
  import dct_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       fv_phase_hold,
    input logic                       fv_issue,
    input logic                       cfg_cal_bank,
    input dct_params_t    [BANKS-1:0] cfg_all_params,
    input dct_tbl_rdata_t [      1:0] mem_jet_rdata
);

  localparam int CORE = 8;
  localparam int TPC = towers_per_cycle(CORE);
  localparam int JET_SLOTS = CORE * CORE / 16;
  localparam int PAIRS = CORE / 2;
  localparam int READS = CORE * CORE / 32;

  // The pair walk starts two cycles after row group 5, the last one that a pair waits
  // for at CORE 8, and the pile-up factor is taken four stages later. The JET reads
  // start at the phase 0 that comes JET_READ_XING crossings after P0.
  localparam int WALK_AT = 5 + 2;
  localparam int FACTOR_AT = WALK_AT + 4;
  localparam int READ_AT = JET_READ_XING * PHASES - CAL_ROW_DELAY;
  localparam int DONE_AT = jet_done(CORE) - CAL_ROW_DELAY;

  dct_timing_t                   lnk_all_timing;
  dct_tower_t  [        TPC-1:0] cal_all_row;
  logic                          cal_all_row_valid;
  logic        [ROW_GROUP_W-1:0] cal_all_row_index;
  dct_xing_t                     cal_all_xing;
  dct_tbl_rd_t [            1:0] jet_mem_rd;
  dct_jet_t    [  JET_SLOTS-1:0] jet_all_jets;
  logic                          jet_all_valid;
  dct_xing_t                     jet_all_xing;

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

  dct_jet #(
      .CORE(CORE)
  ) u_jet (
      .clk              (clk),
      .rst_n            (rst_n),
      .lnk_all_timing   (lnk_all_timing),
      .cal_all_row      (cal_all_row),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_xing     (cal_all_xing),
      .cfg_all_params   (cfg_all_params),
      .jet_mem_rd       (jet_mem_rd),
      .mem_jet_rdata    (mem_jet_rdata),
      .jet_all_jets     (jet_all_jets),
      .jet_all_valid    (jet_all_valid),
      .jet_all_xing     (jet_all_xing)
  );

  // Seed threshold of the pair walk
  dct_tag_fv #(
      .OFFSET (WALK_AT),
      .USES   (PAIRS),
      .VALUE_W(1 + TOWER_ET_W)
  ) u_seed (
      .clk(clk),
      .rst_n(rst_n),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_bank(cal_all_xing.bank),
      .stage_valid(u_jet.strip_all_valid_p0),
      .stage_value({u_jet.strip_all_bank_p0, u_jet.u_seed.threshold_p0}),
      .bank_value({1'b1, cfg_all_params[1].jet_seed_thr, 1'b0, cfg_all_params[0].jet_seed_thr})
  );

  // Pile-up factor
  dct_tag_fv #(
      .OFFSET (FACTOR_AT),
      .USES   (PAIRS),
      .VALUE_W(1 + PU_FACTOR_W)
  ) u_factor (
      .clk              (clk),
      .rst_n            (rst_n),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_bank     (cal_all_xing.bank),
      .stage_valid      (u_jet.u_pileup.stage_valid[4]),
      .stage_value      ({u_jet.u_pileup.stage_bank[4], u_jet.u_pileup.factor_p4}),
      .bank_value       ({1'b1, cfg_all_params[1].pu_factor, 1'b0, cfg_all_params[0].pu_factor})
  );

  // JET bank of the read requests, as issued and at the table port
  dct_tag_fv #(
      .OFFSET(READ_AT - 1),
      .USES  (READS)
  ) u_read_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_bank     (cal_all_xing.bank),
      .stage_valid      (u_jet.u_calib.issue_valid),
      .stage_value      (u_jet.u_calib.issue_bank),
      .bank_value       (2'b10)
  );

  dct_tag_fv #(
      .OFFSET (READ_AT),
      .USES   (READS),
      .VALUE_W(2)
  ) u_read_port (
      .clk              (clk),
      .rst_n            (rst_n),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_bank     (cal_all_xing.bank),
      .stage_valid      (u_jet.u_calib.calib_calib_track_active[0]),
      .stage_value      ({jet_mem_rd[1].bank, jet_mem_rd[0].bank}),
      .bank_value       ({2'b11, 2'b00})
  );

  // Sideband of the jets
  dct_tag_fv #(
      .OFFSET(DONE_AT)
  ) u_output (
      .clk              (clk),
      .rst_n            (rst_n),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_bank     (cal_all_xing.bank),
      .stage_valid      (jet_all_valid),
      .stage_value      (jet_all_xing.bank),
      .bank_value       (2'b10)
  );

  // A table read takes place only for a seed, and only in the request cycles above
  always_comb begin
    if (rst_n && (jet_mem_rd[0].en || jet_mem_rd[1].en)) begin
      assert (u_jet.u_calib.calib_calib_track_active[0]);
    end
  end

  // Both banks reach the table port, and one crossing reads the table while the next
  // one takes its pile-up factor from the other bank
  always_comb begin
    if (rst_n) begin
      cover (u_jet.u_calib.calib_calib_track_active[0] && jet_mem_rd[0].bank);
      cover (u_jet.u_pileup.stage_valid[4] && u_jet.u_calib.issue_valid &&
             (u_jet.u_pileup.stage_bank[4] != u_jet.u_calib.issue_bank));
    end
  end

endmodule
