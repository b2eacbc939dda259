// Flat-port wrapper around dct_jet for the C++ testbench
module dct_jet_tb
  import dct_pkg::*;
#(
    parameter  int CORE      = 16,
    localparam int GRID      = CORE + 2 * HALO,
    localparam int TPC       = GRID * GRID / 8,
    localparam int JET_SLOTS = CORE * CORE / 16,
    localparam int PAIR_W    = $clog2(CORE / 2)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          timing_running,
    input  logic [           PHASE_W-1:0] timing_phase,
    input  logic [    TPC*TOWER_ET_W-1:0] row_total,
    input  logic                          row_valid,
    input  logic [                   2:0] row_index,
    input  logic                          xing_valid,
    input  logic [             BCN_W-1:0] xing_bcn,
    input  logic                          xing_bc0,
    input  logic [           ORBIT_W-1:0] xing_orbit,
    input  logic                          xing_bank,
    input  logic [         LANES_MAX-1:0] xing_lane_bad,
    input  logic                          xing_mem_ue,
    input  logic                          xing_playback,
    input  logic [        TOWER_ET_W-1:0] seed_threshold_a,
    input  logic [        TOWER_ET_W-1:0] seed_threshold_b,
    input  logic [       PU_FACTOR_W-1:0] pu_factor_a,
    input  logic [       PU_FACTOR_W-1:0] pu_factor_b,
    input  logic [                  63:0] param_noise,
    input  logic [                   1:0] rdata_valid,
    input  logic [                   1:0] rdata_ue,
    input  logic [                   1:0] rdata_corrected,
    input  logic [        ROW_DATA_W-1:0] rdata_data_0,
    input  logic [        ROW_DATA_W-1:0] rdata_data_1,
    output logic [                   1:0] rd_en,
    output logic [                   1:0] rd_bank,
    output logic [  TABLE_ROW_ADDR_W-1:0] rd_row_0,
    output logic [  TABLE_ROW_ADDR_W-1:0] rd_row_1,
    output logic                          jet_valid,
    output logic [         JET_SLOTS-1:0] jet_slot_valid,
    output logic [JET_SLOTS*JET_ET_W-1:0] jet_slot_et,
    output logic [       JET_SLOTS*4-1:0] jet_slot_eta,
    output logic [       JET_SLOTS*4-1:0] jet_slot_phi,
    output logic                          out_xing_valid,
    output logic [             BCN_W-1:0] out_xing_bcn,
    output logic                          out_xing_bc0,
    output logic [           ORBIT_W-1:0] out_xing_orbit,
    output logic                          out_xing_bank,
    output logic [         LANES_MAX-1:0] out_xing_lane_bad,
    output logic                          out_xing_mem_ue,
    output logic                          out_xing_playback,
    output logic                          tap_valid,
    output logic [            PAIR_W-1:0] tap_pair,
    output logic [  2*CORE*JET_RAW_W-1:0] tap_raw,
    output logic [2*CORE*JET_STRIP_W-1:0] tap_north,
    output logic [2*CORE*JET_STRIP_W-1:0] tap_south,
    output logic [2*CORE*JET_STRIP_W-1:0] tap_east,
    output logic [2*CORE*JET_STRIP_W-1:0] tap_west
);

  dct_timing_t timing;
  dct_tower_t [TPC-1:0] row;
  dct_xing_t xing;
  dct_params_t [1:0] params;
  dct_tbl_rd_t [1:0] mem_rd;
  dct_tbl_rdata_t [1:0] rdata;
  dct_jet_t [JET_SLOTS-1:0] jets;
  dct_xing_t out_xing;

  // The layer fields carry noise, since only the tower total may reach the jet finder.
  always_comb begin
    timing.running = timing_running;
    timing.phase = timing_phase;
    timing.bcn = xing_bcn;
    timing.orbit = xing_orbit;
    for (int tower = 0; tower < TPC; tower++) begin
      row[tower].total  = row_total[tower*TOWER_ET_W+:TOWER_ET_W];
      row[tower].ecal   = ~row[tower].total[9:0];
      row[tower].hcal   = row[tower].total[10:1] ^ param_noise[9:0];
      row[tower].flags  = param_noise[11:10];
      row[tower].masked = ^param_noise[19:12];
    end
    xing.valid = xing_valid;
    xing.bcn = xing_bcn;
    xing.bc0 = xing_bc0;
    xing.orbit = xing_orbit;
    xing.bank = xing_bank;
    xing.lane_bad = xing_lane_bad;
    xing.mem_ue = xing_mem_ue;
    xing.playback = xing_playback;
    for (int bank = 0; bank < 2; bank++) begin
      params[bank].epoch = param_noise[20+:EPOCH_W] ^ 8'(bank);
      params[bank].eg_seed_thr = param_noise[28+:LAYER_ET_W];
      params[bank].eg_he_ratio = param_noise[38+:RATIO_W];
      params[bank].eg_iso_ratio = param_noise[46+:RATIO_W];
      params[bank].sum_tower_thr = param_noise[40+:TOWER_ET_W];
      params[bank].ht_thr = param_noise[48+:JET_ET_W];
      params[bank].phi_offset = param_noise[30+:PHI_OFFSET_W];
    end
    params[0].jet_seed_thr = seed_threshold_a;
    params[1].jet_seed_thr = seed_threshold_b;
    params[0].pu_factor = pu_factor_a;
    params[1].pu_factor = pu_factor_b;
    rdata[0].valid = rdata_valid[0];
    rdata[0].ue = rdata_ue[0];
    rdata[0].corrected = rdata_corrected[0];
    rdata[0].data = rdata_data_0;
    rdata[1].valid = rdata_valid[1];
    rdata[1].ue = rdata_ue[1];
    rdata[1].corrected = rdata_corrected[1];
    rdata[1].data = rdata_data_1;
  end

  dct_jet #(
      .CORE(CORE)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .lnk_all_timing   (timing),
      .cal_all_row      (row),
      .cal_all_row_valid(row_valid),
      .cal_all_row_index(row_index),
      .cal_all_xing     (xing),
      .cfg_all_params   (params),
      .jet_mem_rd       (mem_rd),
      .mem_jet_rdata    (rdata),
      .jet_all_jets     (jets),
      .jet_all_valid    (jet_valid),
      .jet_all_xing     (out_xing)
  );

  always_comb begin
    rd_en = {mem_rd[1].en, mem_rd[0].en};
    rd_bank = {mem_rd[1].bank, mem_rd[0].bank};
    rd_row_0 = mem_rd[0].row;
    rd_row_1 = mem_rd[1].row;
    for (int slot = 0; slot < JET_SLOTS; slot++) begin
      jet_slot_valid[slot] = jets[slot].valid;
      jet_slot_et[slot*JET_ET_W+:JET_ET_W] = jets[slot].et;
      jet_slot_eta[slot*4+:4] = jets[slot].eta;
      jet_slot_phi[slot*4+:4] = jets[slot].phi;
    end
    out_xing_valid = out_xing.valid;
    out_xing_bcn = out_xing.bcn;
    out_xing_bc0 = out_xing.bc0;
    out_xing_orbit = out_xing.orbit;
    out_xing_bank = out_xing.bank;
    out_xing_lane_bad = out_xing.lane_bad;
    out_xing_mem_ue = out_xing.mem_ue;
    out_xing_playback = out_xing.playback;
  end

  // Window sums of the pair in pile-up stage 2, for the sum checks and the NumPy dump
  assign tap_valid = u_dut.u_pileup.stage_valid[2];
  assign tap_pair  = u_dut.u_pileup.stage_pair[2];
  assign tap_raw   = u_dut.u_pileup.pile_all_raw_p2;
  assign tap_north = u_dut.u_pileup.pile_all_north_p2;
  assign tap_south = u_dut.u_pileup.pile_all_south_p2;
  assign tap_east  = u_dut.u_pileup.pile_all_east_p2;
  assign tap_west  = u_dut.u_pileup.pile_all_west_p2;

endmodule
