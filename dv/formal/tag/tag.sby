# Bank tag of every parameter select and JET read of dct_egm, dct_tau, dct_jet and
# dct_sum at CORE 8, behind dct_cal with a free active bank and a legal crossing
# timing. The proofs are unbounded (PDR). ABC ORs the assertions into one output, so
# pdr proves them together instead of time-slicing between them.
[tasks]
egm: prove egm_unit
tau: prove tau_unit
jet: prove jet_unit
sum: prove sum_unit
reach_egm: reach egm_unit
reach_tau: reach tau_unit
reach_jet: reach jet_unit
reach_sum: reach sum_unit

[options]
prove: mode prove
reach: mode cover
reach_egm: depth 26
reach_tau: depth 26
reach_jet: depth 32
reach_sum: depth 40

[engines]
prove: abc orpos; pdr -c
reach: smtbmc yices

[script]
egm_unit: read_slang dct_crc_pkg.sv dct_rs_pkg.sv dct_pkg.sv dct_window_pkg.sv dct_egm_pkg.sv dct_cal_layer.sv dct_cal.sv dct_row_store.sv dct_seed_test.sv dct_step_sequence.sv dct_egm_column.sv dct_egm_cand.sv dct_slot_collect.sv dct_egm.sv dct_tag_window.sv dct_tag_fv.sv dct_tag_fv_env.sv dct_egm_tag_fv.sv --top dct_egm_tag_fv
egm_unit: prep -top dct_egm_tag_fv
tau_unit: read_slang dct_crc_pkg.sv dct_rs_pkg.sv dct_pkg.sv dct_window_pkg.sv dct_tau_pkg.sv dct_cal_layer.sv dct_cal.sv dct_row_store.sv dct_seed_test.sv dct_step_sequence.sv dct_tau_column.sv dct_tau_cand.sv dct_slot_collect.sv dct_tau.sv dct_tag_window.sv dct_tag_fv.sv dct_tag_fv_env.sv dct_tau_tag_fv.sv --top dct_tau_tag_fv
tau_unit: prep -top dct_tau_tag_fv
jet_unit: read_slang dct_crc_pkg.sv dct_rs_pkg.sv dct_pkg.sv dct_mem_pkg.sv dct_cal_layer.sv dct_cal.sv dct_jet_strip_row.sv dct_jet_strip_line.sv dct_jet_strip.sv dct_jet_seed.sv dct_jet_pileup.sv dct_jet_calib.sv dct_jet.sv dct_tag_window.sv dct_tag_fv.sv dct_tag_fv_env.sv dct_jet_tag_fv.sv --top dct_jet_tag_fv
jet_unit: prep -top dct_jet_tag_fv
sum_unit: read_slang dct_crc_pkg.sv dct_rs_pkg.sv dct_pkg.sv dct_trig_pkg.sv dct_cal_layer.sv dct_cal.sv dct_cordic.sv dct_sum.sv dct_tag_window.sv dct_tag_fv.sv dct_tag_fv_env.sv dct_sum_tag_fv.sv --top dct_sum_tag_fv
sum_unit: prep -top dct_sum_tag_fv
sum: cutpoint w:u_sum.cordic_sum_met w:u_sum.cordic_sum_met_phi w:u_sum.cordic_sum_met_et

[files]
../../../rtl/dct_crc_pkg.sv
../../../rtl/dct_rs_pkg.sv
../../../rtl/dct_pkg.sv
../../../rtl/dct_mem_pkg.sv
../../../rtl/dct_trig_pkg.sv
../../../rtl/dct_window_pkg.sv
../../../rtl/dct_egm_pkg.sv
../../../rtl/dct_tau_pkg.sv
../../../rtl/dct_cal_layer.sv
../../../rtl/dct_cal.sv
../../../rtl/dct_row_store.sv
../../../rtl/dct_seed_test.sv
../../../rtl/dct_step_sequence.sv
../../../rtl/dct_egm_column.sv
../../../rtl/dct_egm_cand.sv
../../../rtl/dct_slot_collect.sv
../../../rtl/dct_egm.sv
../../../rtl/dct_tau_column.sv
../../../rtl/dct_tau_cand.sv
../../../rtl/dct_tau.sv
../../../rtl/dct_jet_strip_row.sv
../../../rtl/dct_jet_strip_line.sv
../../../rtl/dct_jet_strip.sv
../../../rtl/dct_jet_seed.sv
../../../rtl/dct_jet_pileup.sv
../../../rtl/dct_jet_calib.sv
../../../rtl/dct_jet.sv
../../../rtl/dct_cordic.sv
../../../rtl/dct_sum.sv
../../../rtl/check/dct_tag_window.sv
dct_tag_fv.sv
dct_tag_fv_env.sv
dct_egm_tag_fv.sv
dct_tau_tag_fv.sv
dct_jet_tag_fv.sv
dct_sum_tag_fv.sv
