// Energy sums interface checks
module dct_sum_chk
  import dct_pkg::*;
#(
    parameter  int CORE        = 16,
    parameter  int MET_READY   = 29,
    localparam int JET_SLOTS   = CORE * CORE / 16,
    localparam int JET_READY   = jet_done(CORE),
    localparam int SUM_LATENCY = SUM_JET_DELAY
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        cal_all_row_valid,
    input logic      [ROW_GROUP_W-1:0] cal_all_row_index,
    input dct_xing_t                   cal_all_xing,
    input dct_jet_t  [  JET_SLOTS-1:0] jet_all_jets,
    input logic                        jet_all_valid,
    input dct_xing_t                   jet_all_xing,
    input dct_sums_t                   sum_out_sums,
    input logic                        sum_out_valid,
    input dct_xing_t                   sum_out_xing,
    input logic                        met_valid,
    input logic      [      SUM_W-1:0] met_et,
    input logic      [      SUM_W-1:0] met_magnitude,
    input logic      [  PHI_BIN_W-1:0] met_phi
);

  // Cycles after the last row group of a crossing
  localparam int LAST_ROW_AT = CAL_ROW_DELAY + ROW_GROUPS - 1;
  localparam int ROW_TO_MET = MET_READY - LAST_ROW_AT;
  localparam int ROW_TO_JETS = JET_READY - LAST_ROW_AT;
  localparam int MET_TO_RESULT = JET_READY - MET_READY + SUM_LATENCY;

  // Row stream cadence
  a_row_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_all_row_valid && cal_all_row_index != LAST_ROW_GROUP |=>
      cal_all_row_valid && cal_all_row_index == $past(
      cal_all_row_index
  ) + ROW_GROUP_W'(1));

  a_row_first :
  assert property (@(posedge clk) disable iff (!rst_n) cal_all_row_valid && !$past(
      cal_all_row_valid
  ) |-> cal_all_row_index == ROW_GROUP_W'(0));

  a_row_xing_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_all_row_valid && cal_all_row_index != ROW_GROUP_W'(0) |->
      cal_all_xing.bcn == $past(
      cal_all_xing.bcn
  ) && cal_all_xing.bank == $past(
      cal_all_xing.bank
  ));

  // Jet sideband and totals, SUM_LATENCY cycles back
  typedef struct packed {
    logic valid;
    logic [BCN_W-1:0] bcn;
    logic bank;
    logic [SUM_W-1:0] et_total;
  } jet_record_t;

  logic [SUM_W-1:0] jet_et_total;
  jet_record_t jet_record;
  jet_record_t [SUM_LATENCY-1:0] chk_jet_history;

  always_comb begin
    jet_et_total = '0;
    for (int slot = 0; slot < JET_SLOTS; slot++) begin
      if (jet_all_jets[slot].valid) begin
        jet_et_total += SUM_W'(jet_all_jets[slot].et);
      end
    end
    jet_record.valid = jet_all_valid;
    jet_record.bcn = jet_all_xing.bcn;
    jet_record.bank = jet_all_xing.bank;
    jet_record.et_total = jet_et_total;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_jet_history <= '0;
    end else begin
      chk_jet_history <= {chk_jet_history[SUM_LATENCY-2:0], jet_record};
    end
  end

  // Last row groups, MET results and the schedule that pairs them
  typedef struct packed {
    logic valid;
    logic [BCN_W-1:0] bcn;
  } row_record_t;

  typedef struct packed {
    logic valid;
    logic [SUM_W-1:0] et;
    logic [SUM_W-1:0] magnitude;
    logic [PHI_BIN_W-1:0] phi;
  } met_record_t;

  row_record_t row_record;
  met_record_t met_record;
  row_record_t [ROW_TO_JETS-1:0] chk_row_history;
  met_record_t [MET_TO_RESULT-1:0] chk_met_history;

  always_comb begin
    row_record.valid = cal_all_row_valid && cal_all_row_index == LAST_ROW_GROUP;
    row_record.bcn = cal_all_xing.bcn;
    met_record.valid = met_valid;
    met_record.et = met_et;
    met_record.magnitude = met_magnitude;
    met_record.phi = met_phi;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_row_history <= '0;
      chk_met_history <= '0;
    end else begin
      chk_row_history <= {chk_row_history[ROW_TO_JETS-2:0], row_record};
      chk_met_history <= {chk_met_history[MET_TO_RESULT-2:0], met_record};
    end
  end

  a_met_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
      met_valid == chk_row_history[ROW_TO_MET-1].valid);

  a_jet_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
      jet_all_valid == chk_row_history[ROW_TO_JETS-1].valid);

  // The jets meet the MET result of their own crossing
  a_met_paired :
  assert property (@(posedge clk) disable iff (!rst_n)
      jet_all_valid |-> jet_all_xing.bcn == chk_row_history[ROW_TO_JETS-1].bcn);

  a_result_met :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_out_valid |-> chk_met_history[MET_TO_RESULT-1].valid &&
      sum_out_sums.et == chk_met_history[MET_TO_RESULT-1].et &&
      sum_out_sums.met == chk_met_history[MET_TO_RESULT-1].magnitude &&
      sum_out_sums.met_phi == chk_met_history[MET_TO_RESULT-1].phi);

  // One result per crossing, a fixed time after the jets
  a_result_follows_jets :
  assert property (@(posedge clk) disable iff (!rst_n)
      jet_all_valid |-> ##SUM_LATENCY sum_out_valid);

  a_result_has_jets :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_out_valid |-> chk_jet_history[SUM_LATENCY-1].valid);

  a_result_bcn :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_out_valid |-> sum_out_xing.bcn == chk_jet_history[SUM_LATENCY-1].bcn &&
      sum_out_xing.bank == chk_jet_history[SUM_LATENCY-1].bank);

  a_result_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_out_valid |=> !sum_out_valid ##1 !sum_out_valid ##1 !sum_out_valid ##1 !sum_out_valid
      ##1 !sum_out_valid ##1 !sum_out_valid ##1 !sum_out_valid ##1 !sum_out_valid);

  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n) !sum_out_valid |-> $stable(
      sum_out_sums
  ) && $stable(
      sum_out_xing
  ));

  // Phi bins
  a_phi_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_out_valid |-> sum_out_sums.met_phi < PHI_BIN_W'(PHI_BINS) &&
      sum_out_sums.mht_phi < PHI_BIN_W'(PHI_BINS));

  // HT against the jets it came from
  a_ht_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_out_valid |-> sum_out_sums.ht <= chk_jet_history[SUM_LATENCY-1].et_total);

  a_zero_vector :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_out_valid && sum_out_sums.ht == '0 |-> sum_out_sums.mht == '0 &&
      sum_out_sums.mht_phi == '0);

  logic unused_sideband;
  assign unused_sideband = ^{cal_all_xing, jet_all_xing, sum_out_xing};

endmodule

bind dct_sum dct_sum_chk #(
    .CORE     (CORE),
    .MET_READY(MET_READY)
) u_dct_sum_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cal_all_row_valid(cal_all_row_valid),
    .cal_all_row_index(cal_all_row_index),
    .cal_all_xing     (cal_all_xing),
    .jet_all_jets     (jet_all_jets),
    .jet_all_valid    (jet_all_valid),
    .jet_all_xing     (jet_all_xing),
    .sum_out_sums     (sum_out_sums),
    .sum_out_valid    (sum_out_valid),
    .sum_out_xing     (sum_out_xing),
    .met_valid        (cordic_sum_met_valid),
    .met_et           (cordic_sum_met_et),
    .met_magnitude    (cordic_sum_met),
    .met_phi          (cordic_sum_met_phi)
);
