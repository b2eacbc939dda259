rtl/check/dct_cal_chk.sv
rtl/check/dct_cfg_chk.sv
rtl/check/dct_cfg_swap_chk.sv
rtl/check/dct_egm_chk.sv
rtl/check/dct_jet_chk.sv
rtl/check/dct_lnk_align_chk.sv
rtl/check/dct_lnk_chk.sv
rtl/check/dct_lnk_cover.sv
rtl/check/dct_lnk_hx_chk.sv
rtl/check/dct_lnk_lane_chk.sv
rtl/check/dct_lnk_lane_cover.sv
rtl/check/dct_mem_chk.sv
rtl/check/dct_mem_maint_chk.sv
rtl/check/dct_mem_slice_chk.sv
rtl/check/dct_mon_chk.sv
rtl/check/dct_out_chk.sv
rtl/check/dct_rs_dec_bind.sv
rtl/check/dct_rs_dec_chk.sv
rtl/check/dct_rs_update_bind.sv
rtl/check/dct_rs_update_chk.sv
rtl/check/dct_sram_sp_chk.sv
rtl/check/dct_sram_tp_chk.sv
rtl/check/dct_srt_chk.sv
rtl/check/dct_sum_chk.sv
rtl/check/dct_tau_chk.sv
rtl/check/dct_tag_chk.sv
rtl/check/dct_egm_tag_bind.sv
rtl/check/dct_tag_bind.sv
rtl/check/dct_cover.sv
rtl/check/dct_top_chk.sv
rtl/check/dct_spy_chk.sv
rtl/check/dct_spy_ctrl_chk.sv
rtl/check/dct_spy_ring_chk.sv
rtl/check/dct_spy_cover.sv
rtl/check/dct_tau_cover.sv
