// Output framer checks: frame shape, latency, CRC and the crossing of every result
module dct_out_chk
  import dct_pkg::*;
  import dct_crc_pkg::*;
#(
    parameter bit EGM_EN = 1'b1,
    parameter int SRT_TAKE = 54,
    parameter int SUM_TAKE = 63,
    localparam int FIRST_WORD = LATENCY - 2
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input dct_timing_t                                  lnk_all_timing,
    input logic                                         srt_out_valid,
    input dct_xing_t                                    srt_out_xing,
    input logic                                         sum_out_valid,
    input dct_xing_t                                    sum_out_xing,
    input logic        [OUT_LANES-1:0]                  out_valid,
    input logic        [OUT_LANES-1:0][LANE_WORD_W-1:0] out_data,
    input logic                                         xing_start,
    input logic                                         srt_take,
    input logic                                         sum_take,
    input logic                                         frame_load,
    input logic        [    BCN_W-1:0]                  frame_bcn,
    input logic        [    BCN_W-1:0]                  frame_srt_bcn
);

  // Crossing timing back to phase 0
  typedef struct packed {
    logic [BCN_W-1:0]   bcn;
    logic [ORBIT_W-1:0] orbit;
  } timing_record_t;

  timing_record_t timing_record;
  timing_record_t [FIRST_WORD-1:0] chk_timing_history;

  assign timing_record.bcn   = lnk_all_timing.bcn;
  assign timing_record.orbit = lnk_all_timing.orbit;

  always_ff @(posedge clk) begin
    chk_timing_history <= {chk_timing_history[FIRST_WORD-2:0], timing_record};
  end

  // Latency from phase 0 to the header
  a_header_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      xing_start |-> ##FIRST_WORD out_valid == '1 && out_data[0][63:56] == SYNC_MARKER &&
      out_data[0][51:40] == chk_timing_history[FIRST_WORD-1].bcn &&
      out_data[0][31:8] == chk_timing_history[FIRST_WORD-1].orbit);

  // Results belong to the crossing being sent
  a_srt_bcn :
  assert property (@(posedge clk) disable iff (!rst_n)
      srt_take |-> srt_out_xing.valid && srt_out_xing.bcn == chk_timing_history[SRT_TAKE-1].bcn);

  a_sum_bcn :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_take |-> sum_out_xing.valid && sum_out_xing.bcn == chk_timing_history[SUM_TAKE-1].bcn);

  a_frame_results_bcn :
  assert property (@(posedge clk) disable iff (!rst_n) frame_load |-> frame_srt_bcn == frame_bcn);

  a_srt_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) srt_out_valid |-> !srt_take);

  a_sum_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) sum_out_valid |-> !sum_take);

  // Frame shape: nine words on both lanes, zero data while not valid
  logic [PHASE_W-1:0] chk_word;
  logic [OUT_LANES-1:0][CRC16_W-1:0] chk_crc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_word <= '0;
    end else if (out_valid[0]) begin
      chk_word <= (chk_word == PHASE_W'(8)) ? PHASE_W'(0) : chk_word + PHASE_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < OUT_LANES; lane++) begin
      if (out_valid[lane]) begin
        chk_crc[lane] <=
            crc16_word((chk_word == PHASE_W'(0)) ? CRC16_INIT : chk_crc[lane], out_data[lane]);
      end
    end
  end

  a_lanes_together :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid[0] == out_valid[1]);

  a_frame_whole :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid[0] && $past(
      out_valid[0]
  ) |-> chk_word == PHASE_W'(0));

  a_same_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[0] && chk_word == PHASE_W'(0) |-> out_data[0] == out_data[1]);

  a_header_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[0] && chk_word == PHASE_W'(0) |-> out_data[0][63:56] == SYNC_MARKER &&
      out_data[0][55] == (out_data[0][51:40] == '0) && out_data[0][54:52] == '0 &&
      out_data[0][7:6] == '0 && out_data[0][5] == EGM_EN);

  a_spare_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[0] && chk_word == PHASE_W'(7) |-> out_data == '0);

  for (genvar lane = 0; lane < OUT_LANES; lane++) begin : g_lane
    a_zero_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !out_valid[lane] |-> out_data[lane] == '0);

    a_crc_word :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[lane] && chk_word == PHASE_W'(8) |->
        out_data[lane] == {48'h0, chk_crc[lane]});
  end

  a_lane1_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[1] && chk_word == PHASE_W'(6) |-> out_data[1][63:4] == '0);

  // Crossing records in flight
  logic [3:0] chk_records;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_records <= '0;
    end else if (xing_start != frame_load) begin
      chk_records <= xing_start ? chk_records + 4'd1 : chk_records - 4'd1;
    end
  end

  a_records_bound :
  assert property (@(posedge clk) disable iff (!rst_n) chk_records <= 4'd8);

  a_record_present :
  assert property (@(posedge clk) disable iff (!rst_n) frame_load |-> chk_records != '0);

  a_load_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_load |-> !out_valid[0] || chk_word == PHASE_W'(8));

  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      xing_start |=> !xing_start ##1 !xing_start ##1 !xing_start ##1 !xing_start ##1 !xing_start
      ##1 !xing_start ##1 !xing_start ##1 !xing_start);

  logic unused_sideband;
  assign unused_sideband = ^{lnk_all_timing, srt_out_xing, sum_out_xing};

endmodule

bind dct_out dct_out_chk #(
    .EGM_EN  (EGM_EN),
    .SRT_TAKE(SRT_TAKE),
    .SUM_TAKE(SUM_TAKE)
) u_dct_out_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .lnk_all_timing(lnk_all_timing),
    .srt_out_valid (srt_out_valid),
    .srt_out_xing  (srt_out_xing),
    .sum_out_valid (sum_out_valid),
    .sum_out_xing  (sum_out_xing),
    .out_valid     (out_valid),
    .out_data      (out_data),
    .xing_start    (xing_start),
    .srt_take      (srt_take),
    .sum_take      (sum_take),
    .frame_load    (frame_load),
    .frame_bcn     (record.bcn),
    .frame_srt_bcn (out_out_results.srt_xing.bcn)
);
