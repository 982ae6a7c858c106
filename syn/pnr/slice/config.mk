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

export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan: data bands at the bottom and top, tags in the middle
export DIE_AREA         = 0 0 580 680
export CORE_AREA        = 2 2 578 678
export MACRO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)/slice/macros.tcl
export MACRO_PLACE_HALO = 2 2

# Ports on the left and right edges beside the middle of the die, where no
# macro covers M4, the router's on the left and the rest on the right
export PLACE_PINS_ARGS  = -exclude top:* -exclude bottom:* \
  -exclude left:0-176 -exclude left:504-680 \
  -exclude right:0-176 -exclude right:504-680
export PRE_IO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)/slice/pins.tcl

# Placement. The flops of register ports are held at their pins while the
# rest is spread.
export PLACE_DENSITY    = 0.55
export PRE_GLOBAL_PLACE_TCL = $(PNR_CONFIG_DIR)/slice/port_flops.tcl
export POST_GLOBAL_PLACE_TCL = $(PNR_CONFIG_DIR)/slice/port_flops_free.tcl
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1

# Setup repair takes on the worst fifth of the failing ends after the tree
# and after global routing, to keep the run short. With all of them the
# repair after the tree took 7.5 minutes. The worst end is always repaired.
export TNS_END_PERCENT  = 20

# Hold is repaired 40 ps past zero after the tree and after global routing.
# The routed tree spreads 80 ps at WC, where the estimate before routing
# showed 22 ps, and the port paths, which are timed from the reference
# flop's clock, see that spread in full. With no margin an input missed hold
# at WC by 0.3 ps on the extracted wires, with 15 ps another by 0.67 ps.
export HOLD_SLACK_MARGIN = 40

# Setup and hold are repaired again on the extracted wires after detailed
# routing, at both corners, because the margin above is only a guess at the
# routed tree. The hook comes with the tools and is passed in by the run.
ifeq ($(PNR_ROUTED_REPAIR_TCL),)
  $(error PNR_ROUTED_REPAIR_TCL is not set, so no repair would follow detailed routing)
endif
export POST_DETAIL_ROUTE_TCL = $(PNR_ROUTED_REPAIR_TCL)

# Routing
export MAX_ROUTING_LAYER = M9
export FASTROUTE_TCL    = $(PNR_CONFIG_DIR)/slice/fastroute.tcl
export LAYER_PARASITICS_FILE = $(PNR_CONFIG_DIR)/slice/layer_rc.tcl
export PRE_DETAIL_ROUTE_TCL = $(PNR_CONFIG_DIR)/slice/pin_edges.tcl
