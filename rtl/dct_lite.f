rtl/dct_crc_pkg.sv
rtl/dct_rs_pkg.sv
rtl/dct_pkg.sv
rtl/dct_trig_pkg.sv
rtl/dct_lnk_pkg.sv
rtl/dct_mem_pkg.sv
rtl/dct_window_pkg.sv
rtl/dct_tau_pkg.sv
rtl/dct_cal.sv
rtl/dct_cal_layer.sv
rtl/dct_cfg.sv
rtl/dct_cfg_swap.sv
rtl/dct_cmp_swap.sv
rtl/dct_cordic.sv
rtl/dct_jet.sv
rtl/dct_jet_calib.sv
rtl/dct_jet_pileup.sv
rtl/dct_jet_seed.sv
rtl/dct_jet_strip.sv
rtl/dct_jet_strip_line.sv
rtl/dct_jet_strip_row.sv
rtl/dct_lnk.sv
rtl/dct_lnk_align.sv
rtl/dct_lnk_hx.sv
rtl/dct_lnk_lane.sv
rtl/dct_lnk_store.sv
rtl/dct_lnk_timing.sv
rtl/dct_mem.sv
rtl/dct_mem_maint.sv
rtl/dct_mem_slice.sv
rtl/dct_mon.sv
rtl/dct_mon_counter.sv
rtl/dct_mon_events.sv
rtl/dct_out.sv
rtl/dct_row_store.sv
rtl/dct_rs_dec.sv
rtl/dct_rs_enc.sv
rtl/dct_rs_update.sv
rtl/dct_rst_sync.sv
rtl/dct_seed_test.sv
rtl/dct_slot_collect.sv
rtl/dct_sram_sp.sv
rtl/dct_sram_tp.sv
rtl/dct_srt.sv
rtl/dct_srt_list.sv
rtl/dct_srt_net.sv
rtl/dct_step_sequence.sv
rtl/dct_sum.sv
rtl/dct_tau.sv
rtl/dct_tau_cand.sv
rtl/dct_tau_column.sv
rtl/dct_top.sv
