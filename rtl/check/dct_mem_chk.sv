// Datapath port timing and reset rules of the table memory
module dct_mem_chk
  import dct_pkg::*;
  import dct_mem_pkg::*;
#(
    parameter  int CORE = 16,
    localparam int GRID = grid_edge(CORE),
    localparam int POS  = GRID * GRID / 32
) (
    input logic                               clk,
    input logic                               rst_n,
    input dct_timing_t                        lnk_all_timing,
    input dct_tbl_rd_t                        cal_mem_rd,
    input dct_tbl_rdata_t [          POS-1:0] mem_cal_rdata,
    input dct_tbl_rd_t    [JET_POSITIONS-1:0] jet_mem_rd,
    input dct_tbl_rdata_t [JET_POSITIONS-1:0] mem_jet_rdata,
    input logic                               mem_all_clear_done
);

  no_cal_read_before_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !mem_all_clear_done |-> !cal_mem_rd.en);

  cal_read_in_data_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_mem_rd.en |-> lnk_all_timing.phase < PHASE_W'(DATA_PHASES));

  cal_row_is_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_mem_rd.en |-> cal_mem_rd.row == TABLE_ROW_ADDR_W'(lnk_all_timing.phase));

  cal_data_at_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_mem_rd.en |-> ##MEM_RD_LATENCY mem_cal_rdata[0].valid);

  cal_data_only_for_a_read :
  assert property (@(posedge clk) disable iff (!rst_n) mem_cal_rdata[0].valid |-> $past(
      cal_mem_rd.en, MEM_RD_LATENCY
  ));

  clear_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) mem_all_clear_done |=> mem_all_clear_done);

  for (genvar position = 0; position < JET_POSITIONS; position++) begin : g_jet
    no_jet_read_before_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        !mem_all_clear_done |-> !jet_mem_rd[position].en);

    jet_read_in_data_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        jet_mem_rd[position].en |-> lnk_all_timing.phase < PHASE_W'(DATA_PHASES));

    jet_row_in_position :
    assert property (@(posedge clk) disable iff (!rst_n)
        jet_mem_rd[position].en |-> int'(jet_mem_rd[position].row) < CORE * 4);

    jet_data_at_fixed_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        jet_mem_rd[position].en |-> ##MEM_RD_LATENCY mem_jet_rdata[position].valid);

    jet_data_only_for_a_read :
    assert property (@(posedge clk) disable iff (!rst_n) mem_jet_rdata[position].valid |-> $past(
        jet_mem_rd[position].en, MEM_RD_LATENCY
    ));
  end

endmodule

bind dct_mem dct_mem_chk #(
    .CORE(CORE)
) u_dct_mem_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .lnk_all_timing    (lnk_all_timing),
    .cal_mem_rd        (cal_mem_rd),
    .mem_cal_rdata     (mem_cal_rdata),
    .jet_mem_rd        (jet_mem_rd),
    .mem_jet_rdata     (mem_jet_rdata),
    .mem_all_clear_done(mem_all_clear_done)
);
