# Layout settings: blocks, their sizes, libraries and the flow's platform

PNR_CONFIG_DIR := syn/pnr
PNR_PLATFORM   ?= $(FLOW_HOME)/platforms/asap7
PNR_CORES      ?= 3

# The monitor is laid out at the size of the reduced top, the router at
# 4 agents by 4 slices and the slice at 256 sets with its full data path
PNR_BLOCKS := monitor router slice

PNR_TOP_monitor    := smn_monitor
PNR_PARAMS_monitor := NUM_SLICES=4 SETS=256 TRACKERS=48
PNR_TOP_router     := smn_router
PNR_PARAMS_router  := NUM_SLICES=4 NUM_AGENTS=4
PNR_TOP_slice      := smn_slice
PNR_PARAMS_slice   := NUM_SLICES=4 SETS=256 TRACKERS=48 SLICE_INDEX=0

# Gate-level run: the smallest top that the RTL builds (four slices of
# 256 sets, as the slice and tag pipeline require, with 8 trackers) and one
# of the testbench's tests at those parameters
PNR_GATES_PARAMS := NUM_SLICES=4 SETS=256 TRACKERS=8
PNR_GATES_TEST   := test_flows.test_read_shared_miss_then_hit
PNR_GATES_SDC    := syn/constraints.sdc

# Slow-corner cells for synthesis, then the RAM macros, whose Liberty files
# count in ns and so must come after the first cell library
PNR_LIB_DIR := $(PNR_PLATFORM)/lib/NLDM
PNR_CELL_LIBS := $(addprefix $(PNR_LIB_DIR)/asap7sc7p5t_,\
  AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
PNR_MACRO_LIBS := $(addprefix $(PNR_LIB_DIR)/,$(addsuffix .lib,\
  fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46))

# The platform's own cell exclusions, so that synthesis and layout agree
PNR_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Cell models for the gate-level run
PNR_CELL_MODELS := $(wildcard $(PNR_PLATFORM)/verilog/stdcell/*RVT*.v) \
  $(PNR_PLATFORM)/verilog/stdcell/empty.v
