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

# Inner ports connect a block to the other blocks of the LLC rather than to
# its edge; the constraints give them half the period on each side.

# Units are named by the instance prefix of their endpoints. The tag pipe's
# ECC correction, directory decision and victim choice hold no registers of
# their own, so they are named by the stage registers they end at.

# The full block is 16 slices, the router and the monitor. Slices differ only
# in SLICE_INDEX, so one full-size slice is synthesized and timed for all 16.
SYN_BLOCKS := slice router monitor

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

SYN_INNER_PORTS_slice := req_* wdat_* srsp_* rdat_* rsp_* snp_* cfg_i inject_i maint_* \
  victim_event_o error_event_o init_done_o
SYN_FLOP_PORTS_slice := wdat_i wdat_valid_i srsp_i srsp_valid_i rdat_pending_o rsp_pending_o \
  rsp_grant_i snp_pending_o snp_grant_i victim_event_o error_event_o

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

SYN_INNER_PORTS_router := slice_* init_done_i
SYN_FLOP_PORTS_router := slice_wdat_o slice_wdat_valid_o slice_srsp_o slice_srsp_valid_o \
  slice_rdat_pending_i slice_rsp_pending_i slice_rsp_grant_o slice_snp_pending_i slice_snp_grant_o

SYN_TOP_monitor    := smn_monitor
SYN_PARAMS_monitor := NUM_SLICES=16 SETS=2048 TRACKERS=48
SYN_UNITS_monitor  := \
  whole=* \
  counts=u_counts.* \
  errors=u_errors.*
SYN_INNER_PORTS_monitor := cfg_o inject_o maint_* victim_event_i error_event_i init_done_i
SYN_FLOP_PORTS_monitor := victim_event_i error_event_i
