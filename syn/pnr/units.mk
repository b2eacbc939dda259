# Layout units of make pnr at CORE 8

# One line a unit, smallest first: run name, module, parameters
PNR_UNITS := \
  dct_cfg:dct_cfg:CORE=8/EGM_EN=1/SPY_EN=0 \
  dct_mon:dct_mon:CORE=8 \
  dct_mem_slice_jet:dct_mem_slice:ROWS=32/TABLE_JET=1 \
  dct_mem_slice_cal:dct_mem_slice:ROWS=8/TABLE_JET=0 \
  dct_out:dct_out:CORE=8/EGM_EN=1 \
  dct_mem_maint:dct_mem_maint:CORE=8 \
  dct_srt:dct_srt:CORE=8/EGM_EN=1 \
  dct_egm:dct_egm:CORE=8 \
  dct_lnk:dct_lnk:CORE=8 \
  dct_sum:dct_sum:CORE=8 \
  dct_cal:dct_cal:CORE=8 \
  dct_jet:dct_jet:CORE=8
