# Synthesis settings: blocks, their parameters and units, and the slow-corner libraries

PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR  := $(PLATFORM_DIR)/lib/NLDM
SYN_SDC      := syn/constraints.sdc
SYN_PERIOD   := 1739

# Standard cells first, so that their ps stay the time unit; macros last
SYN_CELL_LIBS := \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_MACROS := \
  fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SYN_LIBS := $(addprefix $(SYN_LIB_DIR)/,$(SYN_CELL_LIBS)) \
  $(addprefix $(SYN_LIB_DIR)/,$(addsuffix .lib,$(SYN_MACROS)))

# Ports between blocks. Each block's run times its own side of such a port,
# and the two sides of every connection leave SYN_WIRE for the route between
# the blocks (the reasoning is in syn/README.rst). A port that leaves one of
# our registers must be ready SYN_REGISTER_OUT after the edge, and one that a
# register of ours takes at its edge must arrive SYN_REGISTER_IN before it.
# A port with logic on our side gets the rest of the period once the route
# and the register on the far side have their share, so every connection
# needs a register on at least one side.
SYN_WIRE         := 800
SYN_REGISTER_OUT := 350
SYN_REGISTER_IN  := 200

# Every output drives the first wire and repeater of the route, and every
# input sees the slew of the last repeater at the end of its wire
SYN_PORT_LOAD := 28
SYN_PORT_SLEW := 60

# The whole-LLC run does not use the budgets. It times the router and the
# monitor in place and reads the slice through a model of the port times
# that the slice run of the same make synth measured, with the route's share
# added at every port between blocks.
#
# SYN_PORT_MARGIN is what repair can add to a port path after the port
# report (the port buffer and the real load, 65 ps on the paths we checked).
# The model gives away only the slice's port slack beyond it.
SYN_PORT_MARGIN := 80

# The slice's second layout added about 300 ps to its worst path, so the
# slice should leave synthesis with 250 ps or more between its registers
# (ports left out). The summary reports the target as met or missed but
# does not fail on it.
SYN_INTERNAL_TARGETS := slice=250

# The same 250 ps is kept in the slice's synthesis as a setup margin on the
# paths from clk to clk (the constraints' clock uncertainty), so that
# synthesis works on those paths until they have the room. The summary adds
# the margin back, so its figures stay the slack at 1739 ps.
SYN_SETUP_MARGIN_slice := 250

# Units are named by the instance prefix of their endpoints. The tag pipe's
# ECC correction, directory decision and victim choice hold no registers of
# their own, so they are named by the stage registers they end at.

# The LLC is 16 slices, the router and the monitor. Slices differ only in
# SLICE_INDEX, which sets constants, so one full-size slice is synthesized
# and timed for all 16.
SYN_BLOCKS := slice router monitor llc
comma := ,
space := $(empty) $(empty)

SYN_TOP_slice    := smn_slice
SYN_PARAMS_slice := NUM_SLICES=16 SETS=2048 TRACKERS=48 SLICE_INDEX=0
SYN_UNITS_slice  := \
  arb=u_arb.* \
  lock_table=u_lock_table.* \
  tag_pipe=u_tag_pipe.* \
  tag_t2_ecc=u_tag_pipe.t3_* \
  tag_t3_decide=u_tag_pipe.t4_* \
  tag_t4_victim=u_tag_pipe.t5_* \
  victim_sel=u_tag_pipe.u_victim.* \
  tracker=u_tracker.* \
  snoop_engine=u_snoop_engine.* \
  data_ctrl=u_data_ctrl.* \
  resp_queue=u_data_ctrl.u_resp_queue.* \
  atomic=u_atomic.* \
  wb_axi=u_wb_axi.* \
  event_merge=u_event_merge.*

SYN_REGISTERED_PORTS_slice := \
  req_valid_i req_i req_ready_o req_allowance_o \
  wdat_valid_i wdat_i wdat_ready_o srsp_valid_i srsp_i srsp_ready_o \
  rdat_grant_i rdat_valid_o rdat_o \
  rsp_pending_o rsp_valid_o rsp_o snp_pending_o snp_valid_o snp_o snp_taken_i \
  cfg_i inject_i maint_valid_i maint_i maint_ready_o maint_done_o \
  victim_event_o error_event_o init_done_o rsp_taken_i rdat_taken_i
SYN_LOGIC_PORTS_slice := rdat_pending_o rsp_grant_i snp_grant_i

SYN_TOP_router    := smn_router
SYN_PARAMS_router := NUM_SLICES=16
SYN_UNITS_router  := \
  req=u_req.* \
  wdat=u_wdat.* \
  srsp=u_srsp.* \
  rdat=u_rdat.* \
  wavefront=u_rdat.u_wavefront.* \
  rsp=u_rsp.* \
  snp=u_snp.*

SYN_REGISTERED_PORTS_router := \
  slice_req_valid_o slice_req_o slice_wdat_valid_o slice_wdat_o \
  slice_srsp_valid_o slice_srsp_o slice_rsp_grant_o slice_snp_grant_o route_error_o \
  slice_rdat_pending_i
SYN_LOGIC_PORTS_router := \
  slice_req_ready_i slice_req_allowance_i \
  slice_rdat_grant_o slice_rdat_valid_i slice_rdat_i \
  slice_rsp_pending_i slice_rsp_valid_i slice_rsp_i \
  slice_snp_pending_i slice_snp_valid_i slice_snp_i init_done_i
# The slices tie these readies high
SYN_TIED_PORTS_router := slice_wdat_ready_i slice_srsp_ready_i

SYN_TOP_monitor    := smn_monitor
SYN_PARAMS_monitor := NUM_SLICES=16 SETS=2048 TRACKERS=48
SYN_UNITS_monitor  := \
  whole=* \
  counts=u_counts.* \
  errors=u_errors.*
SYN_REGISTERED_PORTS_monitor := cfg_o inject_o maint_valid_o maint_o error_event_i route_error_i
SYN_LOGIC_PORTS_monitor := maint_ready_i maint_done_i victim_event_i init_done_i

# Synthesis repairs a path only until it meets the clock, so the monitor's
# late paths ended within a few ps of it, and which ones changed from run to
# run. The monitor keeps 100 ps between its registers and from the APB
# inputs, as the slice keeps its 250 ps.
SYN_SETUP_MARGIN_monitor := 100

# All ports between blocks of a run
SYN_INNER_PORTS = $(SYN_REGISTERED_PORTS_$(1)) $(SYN_LOGIC_PORTS_$(1)) $(SYN_TIED_PORTS_$(1))

# The whole LLC. Sixteen full slices do not fit the machine in one run, so
# each slice is a black box with a timing model written from the slice run,
# and the router and the monitor are synthesized in place around them.
SYN_TOP_llc    := smn_llc_top
SYN_PARAMS_llc := NUM_SLICES=16 SETS=2048 TRACKERS=48
SYN_KEEP_llc   := smn_router smn_monitor
SYN_BOXES_llc  := smn_slice
SYN_MODELS_llc := $(BUILD)/synth/slice/smn_slice.lib
SYN_UNITS_llc  := \
  router=u_router/* \
  monitor=u_monitor/*
slice_pins = $(subst $(space),$(comma),$(addprefix g_slice*u_slice/,$(1)))
SYN_CROSSINGS_llc := \
  router_to_slices=$(call slice_pins,req_i* req_valid_i* wdat_i* wdat_valid_i* srsp_i* srsp_valid_i* rdat_grant_i* rsp_grant_i* snp_grant_i*) \
  slices_to_router=$(call slice_pins,req_ready_o* req_allowance_o* rdat_*o* rsp_*o* snp_*o*) \
  monitor_to_slices=$(call slice_pins,cfg_i* inject_i* maint_i* maint_valid_i*) \
  slices_to_monitor=$(call slice_pins,maint_ready_o* maint_done_o* victim_event_o* error_event_o* init_done_o*) \
  agents_to_slices=$(call slice_pins,snp_taken_i* rsp_taken_i* rdat_taken_i*)
