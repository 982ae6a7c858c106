# Router at 4 agents by 4 slices

export PLATFORM         = asap7
export DESIGN_NAME      = smn_router
export DESIGN_NICKNAME  = router
export VERILOG_FILES    = $(SYNTH_NETLIST_FILES)
export SDC_FILE         = $(PNR_CONFIG_DIR)/router/constraint.sdc

export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES)

export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.55
