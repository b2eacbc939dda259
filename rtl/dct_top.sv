// dct top level: link ingest to output frames, tables and APB control
//
// The datapath runs on a fixed nine-cycle schedule set by the timing generator
// in dct_lnk, so no unit stalls another. dct_mem serves the CAL and JET table
// reads of the datapath and the shadow-side requests of dct_cfg, which owns the
// APB port, the banked parameters and the active-bank pointer.

module dct_top
  import dct_pkg::*;
  import dct_lnk_pkg::dct_lnk_err_t;
  import dct_lnk_pkg::dct_lnk_check_t;
  import dct_mem_pkg::dct_mem_counts_t;
  import dct_mem_pkg::dct_mem_mon_t;
  import dct_mem_pkg::JET_POSITIONS;
#(
    parameter  int CORE     = 16,
    parameter  bit EGM_EN   = 1'b1,
    parameter  bit SPY_EN   = 1'b1,
    parameter  bit TAU_EN   = 1'b1,
    localparam int GRID     = grid_edge(CORE),
    localparam int LANES    = lane_count(CORE),
    localparam int HX_LANES = hx_lanes(CORE)
) (
    input logic clk,
    input logic rst_n,

    // Link lanes
    input logic [LANES-1:0] lane_valid,
    input logic [LANES-1:0][LANE_WORD_W-1:0] lane_data,

    // Global trigger lanes
    output logic [OUT_LANES-1:0] out_valid,
    output logic [OUT_LANES-1:0][LANE_WORD_W-1:0] out_data,

    // Halo exchange lanes to the neighbours
    output logic [HX_LANES-1:0] hx_valid,
    output logic [HX_LANES-1:0][LANE_WORD_W-1:0] hx_data,

    // APB4
    input logic [APB_ADDR_W-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [APB_PROT_W-1:0] pprot,
    output logic pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pslverr,

    output logic irq
);

  localparam int TPC = towers_per_cycle(CORE);
  localparam int POS = GRID * GRID / 32;
  localparam int EG_SLOTS = CORE * CORE / 4;
  localparam int TAU_SLOTS = CORE * CORE / 4;
  localparam int JET_SLOTS = CORE * CORE / 16;

  logic rst_sync_n;

  // Link to calibration
  dct_timing_t lnk_all_timing;
  dct_raw_tower_t [TPC-1:0] lnk_cal_towers;
  logic [TPC-1:0] lnk_cal_bad;
  dct_xing_t lnk_cal_xing;
  logic lnk_cal_issue;
  logic lnk_cfg_issue_bc0;
  logic [ORBIT_W-1:0] lnk_cfg_issue_orbit;
  logic lnk_cfg_locked;
  logic lnk_cfg_seeking;
  logic lnk_cfg_exchange;
  logic lnk_cfg_force_pending;
  logic [LANES-1:0] lnk_cfg_aligned;
  logic [LANES-1:0] lnk_mon_lane_error;
  dct_lnk_check_t [LANES-1:0] lnk_mon_lane_check;
  logic [LANES-1:0] lnk_mon_lane_lost;
  dct_lnk_err_t lnk_mon_errors;

  // Spy tap and playback
  logic [LANES-1:0] lnk_spy_valid_s1;
  logic [LANES-1:0][LANE_WORD_W-1:0] lnk_spy_data_s1;
  logic [dct_lnk_pkg::WORD_INDEX_W-1:0] lnk_spy_word_s1;
  logic [BCN_W-1:0] lnk_spy_bcn_s1;
  logic [LANES-1:0] spy_lnk_play_enable;
  logic [LANES-1:0] spy_lnk_play_valid;
  logic [LANES-1:0][LANE_WORD_W-1:0] spy_lnk_play_data;
  logic spy_lnk_playback_s1;
  dct_spy_event_t spy_mon_event;

  // Calibrated rows
  dct_tower_t [TPC-1:0] cal_all_row;
  logic cal_all_row_valid;
  logic [ROW_GROUP_W-1:0] cal_all_row_index;
  dct_xing_t cal_all_xing;

  // Table ports
  dct_tbl_rd_t cal_mem_rd;
  dct_tbl_rdata_t [POS-1:0] mem_cal_rdata;
  dct_tbl_rd_t [JET_POSITIONS-1:0] jet_mem_rd;
  dct_tbl_rdata_t [JET_POSITIONS-1:0] mem_jet_rdata;
  dct_tbl_req_t cfg_mem_req;
  dct_tbl_rsp_t mem_cfg_rsp;
  dct_walk_rsp_t mem_cfg_walk;
  logic mem_cfg_scrub_ue;
  logic mem_cfg_scrub_ue_bank;
  logic mem_all_clear_done;
  dct_mem_counts_t mem_mon_event;
  dct_mem_mon_t mem_mon_counts;

  // Candidates and results
  dct_eg_cand_t [EG_SLOTS-1:0] egm_srt_cands;
  logic egm_srt_valid;
  dct_xing_t egm_srt_xing;
  dct_tau_cand_t [TAU_SLOTS-1:0] tau_srt_cands;
  logic tau_srt_valid;
  dct_xing_t tau_srt_xing;
  dct_jet_t [JET_SLOTS-1:0] jet_all_jets;
  logic jet_all_valid;
  dct_xing_t jet_all_xing;
  dct_jet_t [TOP_N-1:0] srt_out_jets;
  dct_eg_cand_t [TOP_N-1:0] srt_out_cands;
  dct_tau_cand_t [TAU_TOP_N-1:0] srt_out_taus;
  logic srt_out_valid;
  dct_xing_t srt_out_xing;
  dct_sums_t sum_out_sums;
  logic sum_out_valid;
  dct_xing_t sum_out_xing;
  dct_out_event_t out_mon_event;

  // Configuration
  dct_params_t [BANKS-1:0] cfg_all_params;
  logic cfg_cal_bank;
  logic [BANKS-1:0] cfg_out_configured;
  logic [LANES-1:0] cfg_lnk_lane_mask;
  logic [BCN_W-1:0] cfg_lnk_orbit_len;
  logic [ORBIT_W-1:0] cfg_lnk_orbit_preset;
  logic cfg_lnk_resync;
  logic cfg_lnk_force_lock;
  logic [HX_DIRS-1:0] cfg_lnk_hx_tx_en;
  logic [HX_DIRS-1:0] cfg_lnk_hx_rx_en;
  logic [HX_HOP_W-1:0] cfg_lnk_hx_hop;
  dct_cfg_event_t cfg_all_event;

  // Unit register windows
  dct_reg_req_t cfg_mon_req;
  dct_reg_rsp_t mon_cfg_rsp;
  dct_reg_req_t cfg_spy_req;
  dct_reg_rsp_t spy_cfg_rsp;

  dct_rst_sync u_rst_sync (
      .clk(clk),
      .rst_async_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  dct_lnk #(
      .CORE(CORE)
  ) u_lnk (
      .clk(clk),
      .rst_n(rst_sync_n),
      .lane_valid(lane_valid),
      .lane_data(lane_data),
      .mem_all_clear_done(mem_all_clear_done),
      .cfg_lnk_lane_mask(cfg_lnk_lane_mask),
      .cfg_lnk_orbit_len(cfg_lnk_orbit_len),
      .cfg_lnk_orbit_preset(cfg_lnk_orbit_preset),
      .cfg_lnk_resync(cfg_lnk_resync),
      .cfg_lnk_force_lock(cfg_lnk_force_lock),
      .cfg_lnk_hx_tx_en(cfg_lnk_hx_tx_en),
      .cfg_lnk_hx_rx_en(cfg_lnk_hx_rx_en),
      .cfg_lnk_hx_hop(cfg_lnk_hx_hop),
      .hx_valid(hx_valid),
      .hx_data(hx_data),
      .lnk_all_timing(lnk_all_timing),
      .lnk_cal_towers(lnk_cal_towers),
      .lnk_cal_bad(lnk_cal_bad),
      .lnk_cal_xing(lnk_cal_xing),
      .lnk_cal_issue(lnk_cal_issue),
      .lnk_cfg_issue_bc0(lnk_cfg_issue_bc0),
      .lnk_cfg_issue_orbit(lnk_cfg_issue_orbit),
      .lnk_cfg_locked(lnk_cfg_locked),
      .lnk_cfg_seeking(lnk_cfg_seeking),
      .lnk_cfg_exchange(lnk_cfg_exchange),
      .lnk_cfg_force_pending(lnk_cfg_force_pending),
      .lnk_cfg_aligned(lnk_cfg_aligned),
      .lnk_mon_lane_error(lnk_mon_lane_error),
      .lnk_mon_lane_check(lnk_mon_lane_check),
      .lnk_mon_lane_lost(lnk_mon_lane_lost),
      .lnk_mon_errors(lnk_mon_errors),
      .lnk_spy_valid_s1(lnk_spy_valid_s1),
      .lnk_spy_data_s1(lnk_spy_data_s1),
      .lnk_spy_word_s1(lnk_spy_word_s1),
      .lnk_spy_bcn_s1(lnk_spy_bcn_s1),
      .spy_lnk_play_enable(spy_lnk_play_enable),
      .spy_lnk_play_valid(spy_lnk_play_valid),
      .spy_lnk_play_data(spy_lnk_play_data),
      .spy_lnk_playback_s1(spy_lnk_playback_s1)
  );

  dct_cal #(
      .CORE(CORE)
  ) u_cal (
      .clk(clk),
      .rst_n(rst_sync_n),
      .lnk_all_timing(lnk_all_timing),
      .lnk_cal_towers(lnk_cal_towers),
      .lnk_cal_bad(lnk_cal_bad),
      .lnk_cal_xing(lnk_cal_xing),
      .lnk_cal_issue(lnk_cal_issue),
      .cfg_cal_bank(cfg_cal_bank),
      .cal_mem_rd(cal_mem_rd),
      .mem_cal_rdata(mem_cal_rdata),
      .cal_all_row(cal_all_row),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_xing(cal_all_xing)
  );

  // The e/gamma finder drops out of the lite build
  if (EGM_EN) begin : g_egm
    dct_egm #(
        .CORE(CORE)
    ) u_egm (
        .clk(clk),
        .rst_n(rst_sync_n),
        .cal_all_row(cal_all_row),
        .cal_all_row_valid(cal_all_row_valid),
        .cal_all_row_index(cal_all_row_index),
        .cal_all_xing(cal_all_xing),
        .cfg_all_params(cfg_all_params),
        .egm_srt_cands(egm_srt_cands),
        .egm_srt_valid(egm_srt_valid),
        .egm_srt_xing(egm_srt_xing)
    );
  end else begin : g_no_egm
    assign egm_srt_cands = '0;
    assign egm_srt_valid = 1'b0;
    assign egm_srt_xing  = '0;
  end

  // The tau finder stays in the lite build and drops out with TAU_EN
  if (TAU_EN) begin : g_tau
    dct_tau #(
        .CORE(CORE)
    ) u_tau (
        .clk(clk),
        .rst_n(rst_sync_n),
        .cal_all_row(cal_all_row),
        .cal_all_row_valid(cal_all_row_valid),
        .cal_all_row_index(cal_all_row_index),
        .cal_all_xing(cal_all_xing),
        .cfg_all_params(cfg_all_params),
        .tau_srt_cands(tau_srt_cands),
        .tau_srt_valid(tau_srt_valid),
        .tau_srt_xing(tau_srt_xing)
    );
  end else begin : g_no_tau
    assign tau_srt_cands = '0;
    assign tau_srt_valid = 1'b0;
    assign tau_srt_xing  = '0;
  end

  dct_jet #(
      .CORE(CORE)
  ) u_jet (
      .clk(clk),
      .rst_n(rst_sync_n),
      .lnk_all_timing(lnk_all_timing),
      .cal_all_row(cal_all_row),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_xing(cal_all_xing),
      .cfg_all_params(cfg_all_params),
      .jet_mem_rd(jet_mem_rd),
      .mem_jet_rdata(mem_jet_rdata),
      .jet_all_jets(jet_all_jets),
      .jet_all_valid(jet_all_valid),
      .jet_all_xing(jet_all_xing)
  );

  dct_sum #(
      .CORE(CORE)
  ) u_sum (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cal_all_row(cal_all_row),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_xing(cal_all_xing),
      .jet_all_jets(jet_all_jets),
      .jet_all_valid(jet_all_valid),
      .jet_all_xing(jet_all_xing),
      .cfg_all_params(cfg_all_params),
      .sum_out_sums(sum_out_sums),
      .sum_out_valid(sum_out_valid),
      .sum_out_xing(sum_out_xing)
  );

  dct_srt #(
      .CORE  (CORE),
      .EGM_EN(EGM_EN),
      .TAU_EN(TAU_EN)
  ) u_srt (
      .clk(clk),
      .rst_n(rst_sync_n),
      .egm_srt_cands(egm_srt_cands),
      .egm_srt_valid(egm_srt_valid),
      .egm_srt_xing(egm_srt_xing),
      .tau_srt_cands(tau_srt_cands),
      .tau_srt_valid(tau_srt_valid),
      .tau_srt_xing(tau_srt_xing),
      .jet_all_jets(jet_all_jets),
      .jet_all_valid(jet_all_valid),
      .jet_all_xing(jet_all_xing),
      .srt_out_jets(srt_out_jets),
      .srt_out_cands(srt_out_cands),
      .srt_out_taus(srt_out_taus),
      .srt_out_valid(srt_out_valid),
      .srt_out_xing(srt_out_xing)
  );

  dct_out #(
      .CORE  (CORE),
      .EGM_EN(EGM_EN),
      .TAU_EN(TAU_EN)
  ) u_out (
      .clk(clk),
      .rst_n(rst_sync_n),
      .lnk_all_timing(lnk_all_timing),
      .srt_out_jets(srt_out_jets),
      .srt_out_cands(srt_out_cands),
      .srt_out_taus(srt_out_taus),
      .srt_out_valid(srt_out_valid),
      .srt_out_xing(srt_out_xing),
      .sum_out_sums(sum_out_sums),
      .sum_out_valid(sum_out_valid),
      .sum_out_xing(sum_out_xing),
      .cfg_all_params(cfg_all_params),
      .cfg_out_configured(cfg_out_configured),
      .out_valid(out_valid),
      .out_data(out_data),
      .out_mon_event(out_mon_event)
  );

  dct_mem #(
      .CORE(CORE)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_sync_n),
      .lnk_all_timing(lnk_all_timing),
      .cal_mem_rd(cal_mem_rd),
      .mem_cal_rdata(mem_cal_rdata),
      .jet_mem_rd(jet_mem_rd),
      .mem_jet_rdata(mem_jet_rdata),
      .cfg_mem_req(cfg_mem_req),
      .mem_cfg_rsp(mem_cfg_rsp),
      .mem_cfg_walk(mem_cfg_walk),
      .mem_cfg_scrub_ue(mem_cfg_scrub_ue),
      .mem_cfg_scrub_ue_bank(mem_cfg_scrub_ue_bank),
      .mem_all_clear_done(mem_all_clear_done),
      .mem_mon_event(mem_mon_event),
      .mem_mon_counts(mem_mon_counts)
  );

  dct_cfg #(
      .CORE  (CORE),
      .EGM_EN(EGM_EN),
      .SPY_EN(SPY_EN),
      .TAU_EN(TAU_EN)
  ) u_cfg (
      .clk(clk),
      .rst_n(rst_sync_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .lnk_all_timing(lnk_all_timing),
      .lnk_cfg_issue_bc0(lnk_cfg_issue_bc0),
      .lnk_cfg_issue_orbit(lnk_cfg_issue_orbit),
      .lnk_cfg_locked(lnk_cfg_locked),
      .lnk_cfg_seeking(lnk_cfg_seeking),
      .lnk_cfg_exchange(lnk_cfg_exchange),
      .lnk_cfg_force_pending(lnk_cfg_force_pending),
      .lnk_cfg_aligned(lnk_cfg_aligned),
      .cfg_lnk_lane_mask(cfg_lnk_lane_mask),
      .cfg_lnk_orbit_len(cfg_lnk_orbit_len),
      .cfg_lnk_orbit_preset(cfg_lnk_orbit_preset),
      .cfg_lnk_resync(cfg_lnk_resync),
      .cfg_lnk_force_lock(cfg_lnk_force_lock),
      .cfg_lnk_hx_tx_en(cfg_lnk_hx_tx_en),
      .cfg_lnk_hx_rx_en(cfg_lnk_hx_rx_en),
      .cfg_lnk_hx_hop(cfg_lnk_hx_hop),
      .cfg_all_params(cfg_all_params),
      .cfg_cal_bank(cfg_cal_bank),
      .cfg_out_configured(cfg_out_configured),
      .cfg_mem_req(cfg_mem_req),
      .mem_cfg_rsp(mem_cfg_rsp),
      .mem_cfg_walk(mem_cfg_walk),
      .mem_cfg_scrub_ue(mem_cfg_scrub_ue),
      .mem_cfg_scrub_ue_bank(mem_cfg_scrub_ue_bank),
      .mem_all_clear_done(mem_all_clear_done),
      .cfg_mon_req(cfg_mon_req),
      .mon_cfg_rsp(mon_cfg_rsp),
      .cfg_spy_req(cfg_spy_req),
      .spy_cfg_rsp(spy_cfg_rsp),
      .cfg_all_event(cfg_all_event)
  );

  dct_mon #(
      .CORE(CORE)
  ) u_mon (
      .clk(clk),
      .rst_n(rst_sync_n),
      .lnk_mon_lane_error(lnk_mon_lane_error),
      .lnk_mon_lane_check(lnk_mon_lane_check),
      .lnk_mon_lane_lost(lnk_mon_lane_lost),
      .mem_mon_counts(mem_mon_counts),
      .cfg_all_event(cfg_all_event),
      .out_mon_event(out_mon_event),
      .spy_mon_event(spy_mon_event),
      .cfg_mon_req(cfg_mon_req),
      .mon_cfg_rsp(mon_cfg_rsp),
      .irq(irq)
  );

  // Spy and playback drop out of the lite build, where dct_cfg leaves their window
  // unmapped
  if (SPY_EN) begin : g_spy
    dct_spy #(
        .CORE(CORE)
    ) u_spy (
        .clk(clk),
        .rst_n(rst_sync_n),
        .lnk_spy_locked(lnk_cfg_locked),
        .lnk_spy_word_s1(lnk_spy_word_s1),
        .lnk_spy_bcn_s1(lnk_spy_bcn_s1),
        .lnk_spy_valid_s1(lnk_spy_valid_s1),
        .lnk_spy_data_s1(lnk_spy_data_s1),
        .spy_lnk_play_enable(spy_lnk_play_enable),
        .spy_lnk_play_valid(spy_lnk_play_valid),
        .spy_lnk_play_data(spy_lnk_play_data),
        .spy_lnk_playback_s1(spy_lnk_playback_s1),
        .out_data(out_data),
        .lnk_mon_lane_error(lnk_mon_lane_error),
        .lnk_mon_errors(lnk_mon_errors),
        .mem_mon_event(mem_mon_event),
        .cfg_all_event(cfg_all_event),
        .cfg_lnk_orbit_len(cfg_lnk_orbit_len),
        .cfg_spy_req(cfg_spy_req),
        .spy_cfg_rsp(spy_cfg_rsp),
        .spy_mon_event(spy_mon_event)
    );
  end else begin : g_no_spy
    logic unused_spy;

    assign unused_spy = ^{cfg_spy_req, lnk_spy_valid_s1, lnk_spy_data_s1, lnk_spy_word_s1,
                          lnk_spy_bcn_s1};
    assign spy_lnk_play_enable = '0;
    assign spy_lnk_play_valid = '0;
    assign spy_lnk_play_data = '0;
    assign spy_lnk_playback_s1 = 1'b0;
    assign spy_cfg_rsp = '0;
    assign spy_mon_event = '0;
  end

endmodule
