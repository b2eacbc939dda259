// Cover points of the top-level test plan
//
// Each point names the test plan case that must reach it. Verilator counts the
// points into the coverage data of a build made with --coverage-user, and
// make coverage reports every point as hit or missed.

module dct_cover
  import dct_pkg::*;
  import dct_lnk_pkg::dct_lnk_err_t;
  import dct_mem_pkg::dct_mem_counts_t;
  import dct_mem_pkg::MON_EVENT_W;
#(
    parameter  int CORE      = 16,
    parameter  bit EGM_EN    = 1'b1,
    parameter  bit SPY_EN    = 1'b1,
    parameter  bit TAU_EN    = 1'b1,
    localparam int GRID      = grid_edge(CORE),
    localparam int LANES     = lane_count(CORE),
    localparam int TPC       = towers_per_cycle(CORE),
    localparam int ROWS      = rows_per_group(CORE),
    localparam int EG_SLOTS  = CORE * CORE / 4,
    localparam int JET_SLOTS = CORE * CORE / 16
) (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n,

    input logic [LANES-1:0] lane_valid,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic pready,
    input logic pslverr,

    input dct_timing_t lnk_all_timing,
    input dct_raw_tower_t [TPC-1:0] lnk_cal_towers,
    input logic [TPC-1:0] lnk_cal_bad,
    input logic lnk_cfg_locked,
    input logic [LANES-1:0] lnk_cfg_aligned,
    input dct_lnk_err_t lnk_mon_errors,
    input logic [LANES-1:0] cfg_lnk_lane_mask,
    input logic cfg_lnk_resync,
    input logic cfg_lnk_force_lock,

    input dct_tower_t [TPC-1:0] cal_all_row,
    input logic cal_all_row_valid,
    input dct_xing_t cal_all_xing,

    input dct_eg_cand_t [EG_SLOTS-1:0] egm_srt_cands,
    input logic egm_srt_valid,
    input dct_jet_t [JET_SLOTS-1:0] jet_all_jets,
    input logic jet_all_valid,
    input dct_tau_cand_t [TAU_TOP_N-1:0] srt_out_taus,
    input logic srt_out_valid,

    input dct_mem_counts_t mem_mon_event,
    input logic mem_cfg_scrub_ue,
    input logic mem_cfg_scrub_ue_bank,
    input logic cfg_cal_bank,

    input dct_cfg_event_t cfg_all_event,
    input logic swap_armed,
    input logic swap_shadow_in_use,
    input logic swap_commit_pending,

    input logic [LANES-1:0] lnk_mon_lane_error,
    input logic irq,
    input logic [MON_STATUS_W-1:0] mon_status_set,
    input logic [MON_STATUS_W-1:0] mon_status_w1c,
    input logic [MON_STATUS_W-1:0] mon_status_q,
    input logic mon_counters_clear,
    input logic [MON_WIDE_COUNTERS-1:0][MON_EVENT_W-1:0] mon_increment,
    input logic mon_request,
    input logic mon_request_error
);

  localparam dct_raw_tower_t SATURATED = '{flags: '0, hcal: '1, ecal: '1};

  // Row conditions
  logic row_saturated;
  logic row_eta_tie;
  logic row_phi_tie;
  logic all_jet_slots;
  logic any_eg_cand;

  always_comb begin
    row_saturated = 1'b1;
    for (int index = 0; index < TPC; index++) begin
      if ({lnk_cal_towers[index].hcal, lnk_cal_towers[index].ecal} !=
          {SATURATED.hcal, SATURATED.ecal}) begin
        row_saturated = 1'b0;
      end
    end
  end

  // Equal nonzero neighbours in eta inside a phi row, and in phi across rows
  always_comb begin
    row_eta_tie = 1'b0;
    row_phi_tie = 1'b0;
    for (int row = 0; row < ROWS; row++) begin
      for (int eta = 0; eta < GRID; eta++) begin
        if (eta + 1 < GRID && cal_all_row[row*GRID+eta].total != '0 &&
            cal_all_row[row*GRID+eta].total == cal_all_row[row*GRID+eta+1].total) begin
          row_eta_tie = 1'b1;
        end
        if (row + 1 < ROWS && cal_all_row[row*GRID+eta].total != '0 &&
            cal_all_row[row*GRID+eta].total == cal_all_row[(row+1)*GRID+eta].total) begin
          row_phi_tie = 1'b1;
        end
      end
    end
  end

  always_comb begin
    all_jet_slots = 1'b1;
    for (int slot = 0; slot < JET_SLOTS; slot++) begin
      if (!jet_all_jets[slot].valid) begin
        all_jet_slots = 1'b0;
      end
    end
  end

  always_comb begin
    any_eg_cand = 1'b0;
    for (int slot = 0; slot < EG_SLOTS; slot++) begin
      if (egm_srt_cands[slot].valid) begin
        any_eg_cand = 1'b1;
      end
    end
  end

  logic result_strobe;
  assign result_strobe = cfg_all_event.result_valid;

  // Lock and traffic (top_smoke, top_skew, top_late_lane)
  c_lock :
  cover property (@(posedge clk) disable iff (!rst_sync_n) $rose(lnk_cfg_locked));

  c_force_lock :
  cover property (@(posedge clk) disable iff (!rst_sync_n) cfg_lnk_force_lock);

  c_locked_with_unaligned_lane :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      lnk_cfg_locked && !(&(lnk_cfg_aligned | cfg_lnk_lane_mask)));

  // Saturated towers everywhere (top_latency)
  c_row_saturated :
  cover property (@(posedge clk) disable iff (!rst_sync_n) lnk_all_timing.running && row_saturated);

  // Lane errors and masking (top_lane_errors, top_lane_slip)
  c_error_crc :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      lnk_mon_errors.valid && lnk_mon_errors.kinds.crc);

  c_error_marker :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      lnk_mon_errors.valid && lnk_mon_errors.kinds.marker);

  c_error_lane_id :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      lnk_mon_errors.valid && lnk_mon_errors.kinds.lane_id);

  c_error_bcn :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      lnk_mon_errors.valid && lnk_mon_errors.kinds.bcn);

  c_error_bc0 :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      lnk_mon_errors.valid && lnk_mon_errors.kinds.bc0);

  c_error_word_invalid :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      lnk_mon_errors.valid && lnk_mon_errors.kinds.word_invalid);

  c_lane_lost :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      lnk_mon_errors.valid && lnk_mon_errors.lane_lost);

  c_lane_relocked :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      lnk_mon_errors.valid && lnk_mon_errors.lane_relocked);

  c_bad_lane_zeroed :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      lnk_all_timing.running && (|lnk_cal_bad));

  c_masked_lane_locked :
  cover property (@(posedge clk) disable iff (!rst_sync_n) lnk_cfg_locked && (|cfg_lnk_lane_mask));

  // Resets under traffic and the first access after them (top_reset_traffic)
  c_reset_under_traffic :
  cover property (@(posedge clk) !rst_n && (|lane_valid));

  c_access_after_reset :
  cover property (@(posedge clk) $rose(rst_sync_n) && psel);

  // Commit results (top_commit_random, top_commit_fail, top_orbit_wrap,
  // top_ue_repair, top_rollback)
  c_commit_ok :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      result_strobe && cfg_all_event.result == RESULT_OK);

  c_commit_mismatch :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      result_strobe && cfg_all_event.result == RESULT_MISMATCH);

  c_commit_ue :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      result_strobe && cfg_all_event.result == RESULT_UE);

  c_commit_past :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      result_strobe && cfg_all_event.result == RESULT_PAST);

  c_commit_cancelled :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      result_strobe && cfg_all_event.result == RESULT_CANCELLED);

  c_commit_resync :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      result_strobe && cfg_all_event.result == RESULT_RESYNC);

  c_rollback :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      result_strobe && cfg_all_event.result == RESULT_ROLLBACK);

  c_resync :
  cover property (@(posedge clk) disable iff (!rst_sync_n) cfg_lnk_resync);

  c_orbit_wrap :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      lnk_all_timing.running && (lnk_all_timing.orbit == '0) && ($past(
      lnk_all_timing.orbit
  ) == '1));

  // Corner cases of the swap (top_commit_scrub_ue, top_commit_random, top_drain)
  c_scrub_ue_on_armed_shadow :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      swap_armed && mem_cfg_scrub_ue && (mem_cfg_scrub_ue_bank != cfg_cal_bank));

  c_lane_lost_while_armed :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      swap_armed && lnk_mon_errors.valid && lnk_mon_errors.lane_lost);

  c_lane_lost_while_draining :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      swap_shadow_in_use && lnk_mon_errors.valid && lnk_mon_errors.lane_lost);

  c_commit_during_drain :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      swap_commit_pending && swap_shadow_in_use);

  c_read_while_draining :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      swap_shadow_in_use && psel && penable && pready && !pwrite);

  // APB errors (top_active_write, top_ue_repair, top_rollback)
  c_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      psel && penable && pready && pwrite && pslverr);

  c_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      psel && penable && pready && !pwrite && pslverr);

  // Table upsets (top_upset_repair, top_cal_ue, top_jet_ue)
  c_cal_corrected :
  cover property (@(posedge clk) disable iff (!rst_sync_n) (|mem_mon_event.cal_corrected));

  c_jet_corrected :
  cover property (@(posedge clk) disable iff (!rst_sync_n) (|mem_mon_event.jet_corrected));

  c_cal_ue :
  cover property (@(posedge clk) disable iff (!rst_sync_n) (|mem_mon_event.cal_ue));

  c_jet_ue :
  cover property (@(posedge clk) disable iff (!rst_sync_n) (|mem_mon_event.jet_ue));

  c_scrub_ue :
  cover property (@(posedge clk) disable iff (!rst_sync_n) (|mem_mon_event.scrub_ue));

  c_write_back :
  cover property (@(posedge clk) disable iff (!rst_sync_n) (|mem_mon_event.wb_done));

  c_ue_in_frame :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      cal_all_row_valid && cal_all_xing.mem_ue);

  // Ties and jets (top_ties, top_jet_edge, top_drain)
  c_tie_eta :
  cover property (@(posedge clk) disable iff (!rst_sync_n) cal_all_row_valid && row_eta_tie);

  c_tie_phi :
  cover property (@(posedge clk) disable iff (!rst_sync_n) cal_all_row_valid && row_phi_tie);

  c_jets_every_slot :
  cover property (@(posedge clk) disable iff (!rst_sync_n) jet_all_valid && all_jet_slots);

  // Monitor status, clear and interrupt (mon_irq, mon_reset, mon_lanes, mon_scrub,
  // mon_writeback, mon_slverr). Counter saturation is reached in the monitor
  // unit test only, so it has no point here.
  logic mon_increment_any;

  assign mon_increment_any = mon_increment != '0;

  c_mon_w1c_meets_event :
  cover property (@(posedge clk) disable iff (!rst_sync_n) (|(mon_status_w1c & mon_status_set)));

  c_mon_w1c_clears :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      (|(mon_status_w1c & mon_status_q & ~mon_status_set)));

  c_mon_clear :
  cover property (@(posedge clk) disable iff (!rst_sync_n) mon_counters_clear);

  c_mon_clear_meets_event :
  cover property (@(posedge clk) disable iff (!rst_sync_n) mon_counters_clear && mon_increment_any);

  c_mon_irq_raised :
  cover property (@(posedge clk) disable iff (!rst_sync_n) $rose(irq));

  c_mon_irq_cleared :
  cover property (@(posedge clk) disable iff (!rst_sync_n) $fell(irq));

  c_mon_reset_irq_high :
  cover property (@(posedge clk) !rst_sync_n && $past(rst_sync_n && irq));

  c_mon_every_lane_bad :
  cover property (@(posedge clk) disable iff (!rst_sync_n) (&lnk_mon_lane_error));

  c_mon_scrub_pass_a :
  cover property (@(posedge clk) disable iff (!rst_sync_n) mon_increment[MON_CNT_SCRUB_PASS] != '0);

  c_mon_scrub_pass_b :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      mon_increment[MON_CNT_SCRUB_PASS+1] != '0);

  c_mon_wb_dropped :
  cover property (@(posedge clk) disable iff (!rst_sync_n) mon_status_set[MON_ST_WB_DROPPED]);

  c_mon_unmapped :
  cover property (@(posedge clk) disable iff (!rst_sync_n) mon_request && mon_request_error);

  // Spy events at the monitor (top_spy_capture_register, top_spy_replay,
  // top_spy_no_bcn), in the builds with the spy
  if (SPY_EN) begin : g_spy_events
    c_mon_spy_triggered :
    cover property (@(posedge clk) disable iff (!rst_sync_n) mon_status_set[MON_ST_SPY_TRIGGERED]);

    c_mon_spy_frozen :
    cover property (@(posedge clk) disable iff (!rst_sync_n) mon_status_set[MON_ST_SPY_FROZEN]);

    c_mon_playback_done :
    cover property (@(posedge clk) disable iff (!rst_sync_n) mon_status_set[MON_ST_PLAYBACK_DONE]);

    c_mon_playback_error :
    cover property (@(posedge clk) disable iff (!rst_sync_n) mon_status_set[MON_ST_PLAYBACK_ERROR]);
  end else begin : g_no_spy
    // The spy window answers SLVERR in the build without the spy (top_spy_lite)
    c_spy_window_refused :
    cover property (@(posedge clk) disable iff (!rst_sync_n)
        psel && penable && pready && pslverr &&
        (paddr[APB_ADDR_W-1:UNIT_WINDOW_ADDR_W] ==
         REG_SPY_BASE[APB_ADDR_W-1:UNIT_WINDOW_ADDR_W]));
  end

  // e/gamma candidates, in the build with the finder only
  if (EGM_EN) begin : g_egm
    c_eg_candidate :
    cover property (@(posedge clk) disable iff (!rst_sync_n) egm_srt_valid && any_eg_cand);
  end

  // A full tau list, in the builds with the tau finder (top_random)
  if (TAU_EN) begin : g_tau
    c_tau_list_full :
    cover property (@(posedge clk) disable iff (!rst_sync_n)
        srt_out_valid && srt_out_taus[TAU_TOP_N-1].valid);
  end

endmodule

bind dct_top dct_cover #(
    .CORE  (CORE),
    .EGM_EN(EGM_EN),
    .SPY_EN(SPY_EN),
    .TAU_EN(TAU_EN)
) u_dct_cover (
    .clk                  (clk),
    .rst_n                (rst_n),
    .rst_sync_n           (rst_sync_n),
    .lane_valid           (lane_valid),
    .paddr                (paddr),
    .psel                 (psel),
    .penable              (penable),
    .pwrite               (pwrite),
    .pready               (pready),
    .pslverr              (pslverr),
    .lnk_all_timing       (lnk_all_timing),
    .lnk_cal_towers       (lnk_cal_towers),
    .lnk_cal_bad          (lnk_cal_bad),
    .lnk_cfg_locked       (lnk_cfg_locked),
    .lnk_cfg_aligned      (lnk_cfg_aligned),
    .lnk_mon_errors       (lnk_mon_errors),
    .cfg_lnk_lane_mask    (cfg_lnk_lane_mask),
    .cfg_lnk_resync       (cfg_lnk_resync),
    .cfg_lnk_force_lock   (cfg_lnk_force_lock),
    .cal_all_row          (cal_all_row),
    .cal_all_row_valid    (cal_all_row_valid),
    .cal_all_xing         (cal_all_xing),
    .egm_srt_cands        (egm_srt_cands),
    .egm_srt_valid        (egm_srt_valid),
    .jet_all_jets         (jet_all_jets),
    .jet_all_valid        (jet_all_valid),
    .srt_out_taus         (srt_out_taus),
    .srt_out_valid        (srt_out_valid),
    .mem_mon_event        (mem_mon_event),
    .mem_cfg_scrub_ue     (mem_cfg_scrub_ue),
    .mem_cfg_scrub_ue_bank(mem_cfg_scrub_ue_bank),
    .cfg_cal_bank         (cfg_cal_bank),
    .cfg_all_event        (cfg_all_event),
    .swap_armed           (u_cfg.armed),
    .swap_shadow_in_use   (u_cfg.shadow_in_use),
    .swap_commit_pending  (u_cfg.commit_pending),
    .lnk_mon_lane_error   (lnk_mon_lane_error),
    .irq                  (irq),
    .mon_status_set       (u_mon.status_set),
    .mon_status_w1c       (u_mon.status_w1c),
    .mon_status_q         (u_mon.status_q),
    .mon_counters_clear   (u_mon.counters_clear),
    .mon_increment        (u_mon.events_mon_inc_s2),
    .mon_request          (u_mon.cfg_mon_req.valid),
    .mon_request_error    (u_mon.request_error)
);
