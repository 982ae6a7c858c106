# Slice at 256 sets with 48 trackers and the full data path

export PLATFORM         = asap7
export DESIGN_NAME      = smn_slice
export DESIGN_NICKNAME  = slice
export VERILOG_FILES    = $(SYNTH_NETLIST_FILES)
export SDC_FILE         = $(PNR_CONFIG_DIR)/slice/constraint.sdc

# RAM macros
MACROS = fakeram7_2048x39 fakeram7_64x256 fakeram7_256x256 fakeram7_128x64 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.55
