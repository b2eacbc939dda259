# OpenROAD flow synthesis of dct on ASAP7
# The make target passes DCT_ROOT, DCT_TOP, DCT_FILELIST, DCT_PARAMS and
# DCT_BUILD, and DCT_BLACKBOXES for the top level.

export PLATFORM = asap7
export DESIGN_NAME = $(DCT_TOP)
export DESIGN_NICKNAME = $(DCT_BUILD)

export VERILOG_FILES = $(addprefix $(DCT_ROOT)/,$(shell sed -e 's/\#.*//' $(DCT_ROOT)/$(DCT_FILELIST))) \
  $(DCT_ROOT)/syn/dct_fakeram_blackbox.sv
export VERILOG_DEFINES = -D DCT_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(DCT_PARAMS)
export SDC_FILE = $(DCT_ROOT)/syn/dct_top.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# The top level is flattened around its units, which are black boxes there
# and carry no cost for keep_hierarchy.
export SYNTH_HIERARCHICAL = $(if $(strip $(DCT_BLACKBOXES)),0,1)
export SYNTH_BLACKBOXES = $(DCT_BLACKBOXES)
export ADDER_MAP_FILE =

# The speed script keeps ABC busy for hours on this design, so we use the area
# script, which still maps against the clock period (abc -D).
export ABC_AREA = 1

# Table and spy memories, and the two-port RAM of the exchange core-lane delay
DCT_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram_256x128 fakeram7_2048x39 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(DCT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(DCT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Slow corner
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
