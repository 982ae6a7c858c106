# Monitor at the reduced size: 4 slices, 256 sets, 48 trackers

export PLATFORM         = asap7
export DESIGN_NAME      = smn_monitor
export DESIGN_NICKNAME  = monitor
export VERILOG_FILES    = $(SYNTH_NETLIST_FILES)
export SDC_FILE         = $(PNR_CONFIG_DIR)/monitor/constraint.sdc

export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES)

export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.60
