// Interface checks of dct_cal

module dct_cal_chk
  import dct_pkg::*;
#(
    parameter  int CORE = 16,
    localparam int GRID = grid_edge(CORE),
    localparam int TPC  = towers_per_cycle(CORE),
    localparam int POS  = GRID * GRID / 32
) (
    input logic                     clk,
    input logic                     rst_n,
    input dct_timing_t              lnk_all_timing,
    input dct_xing_t                lnk_cal_xing,
    input logic                     cfg_cal_bank,
    input dct_tbl_rd_t              cal_mem_rd,
    input dct_tbl_rdata_t [POS-1:0] mem_cal_rdata,
    input dct_tower_t     [TPC-1:0] cal_all_row,
    input logic                     cal_all_row_valid,
    input logic           [    2:0] cal_all_row_index,
    input dct_xing_t                cal_all_xing
);

  localparam int LAST_GROUP = DATA_PHASES - 1;

  logic [PHASE_W-1:0] phase;
  logic all_rows_back;
  logic bad_sum;

  assign phase = lnk_all_timing.phase;

  always_comb begin
    all_rows_back = 1'b1;
    for (int position = 0; position < POS; position++) begin
      all_rows_back = all_rows_back && mem_cal_rdata[position].valid;
    end
    bad_sum = 1'b0;
    for (int index = 0; index < TPC; index++) begin
      if (cal_all_row[index].total != TOWER_ET_W'(cal_all_row[index].ecal)
          + TOWER_ET_W'(cal_all_row[index].hcal)) begin
        bad_sum = 1'b1;
      end
    end
  end

  // Reads only in data phases, row = phase, one bank per crossing. The request is
  // registered a cycle ahead, so it must still match the live phase exactly.
  a_read_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_mem_rd.en == (lnk_cal_xing.valid && phase < PHASE_W'(DATA_PHASES)));

  a_read_in_data_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_mem_rd.en |-> phase < PHASE_W'(DATA_PHASES) && int'(cal_mem_rd.row) == int'(phase));

  a_read_every_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_mem_rd.en && int'(phase) < LAST_GROUP |=> cal_mem_rd.en);

  a_read_bank_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_mem_rd.en && phase == '0 |-> cal_mem_rd.bank == cfg_cal_bank);

  a_read_bank_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_mem_rd.en && phase != '0 |-> cal_mem_rd.bank == $past(
      cal_mem_rd.bank
  ));

  // Reads in flight, cleared by reset so that nothing before it counts
  logic [MEM_RD_LATENCY-1:0] reads_in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_in_flight_q <= '0;
    end else if (cal_mem_rd.en || reads_in_flight_q != '0) begin
      reads_in_flight_q <= {reads_in_flight_q[MEM_RD_LATENCY-2:0], cal_mem_rd.en};
    end
  end

  a_rows_come_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      reads_in_flight_q[MEM_RD_LATENCY-1] |-> all_rows_back);

  // Row groups 0 to 7 in consecutive cycles, CAL_ROW_DELAY after phase 0
  a_row_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      lnk_cal_xing.valid && phase == '0 |-> ##CAL_ROW_DELAY cal_all_row_valid
      && cal_all_row_index == '0);

  a_row_start :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      cal_all_row_valid
  ) |-> cal_all_row_index == '0);

  a_row_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_all_row_valid && int'(cal_all_row_index) != LAST_GROUP |=>
      cal_all_row_valid && cal_all_row_index == $past(
      cal_all_row_index
  ) + 1'b1);

  // Sideband constant within the crossing, MEM_UE only grows
  a_xing_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_all_row_valid && cal_all_row_index != '0 |->
      cal_all_xing.valid && $stable(
      {cal_all_xing.bcn, cal_all_xing.orbit, cal_all_xing.bank, cal_all_xing.lane_bad}
  ) && (cal_all_xing.mem_ue || !$past(
      cal_all_xing.mem_ue
  )));

  // Every row group carries the bank of its own table read, which the units downstream
  // use for their parameters and JET reads
  a_xing_tag :
  assert property (@(posedge clk) disable iff (!rst_n) cal_all_row_valid |-> $past(
      cal_mem_rd.en, CAL_ROW_DELAY
  ) && cal_all_xing.bank == $past(
      cal_mem_rd.bank, CAL_ROW_DELAY
  ));

  a_tower_sum :
  assert property (@(posedge clk) disable iff (!rst_n) cal_all_row_valid |-> !bad_sum);

endmodule

bind dct_cal dct_cal_chk #(
    .CORE(CORE)
) u_dct_cal_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lnk_all_timing   (lnk_all_timing),
    .lnk_cal_xing     (lnk_cal_xing),
    .cfg_cal_bank     (cfg_cal_bank),
    .cal_mem_rd       (cal_mem_rd),
    .mem_cal_rdata    (mem_cal_rdata),
    .cal_all_row      (cal_all_row),
    .cal_all_row_valid(cal_all_row_valid),
    .cal_all_row_index(cal_all_row_index),
    .cal_all_xing     (cal_all_xing)
);
