// One cache slice

module smn_slice
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
  parameter int unsigned NUM_SLICES = 16,
  parameter int unsigned SETS = 2048,
  parameter int unsigned TRACKERS = 48,
  parameter int unsigned SLICE_INDEX = 0
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,

  // From the router
  input  logic                    req_valid_i,
  input  slice_req_t              req_i,
  output logic                    req_ready_o,
  input  logic                    wdat_valid_i,
  input  slice_wdat_t             wdat_i,
  output logic                    wdat_ready_o,
  input  logic                    srsp_valid_i,
  input  slice_srsp_t             srsp_i,
  output logic                    srsp_ready_o,

  // To the router: pending per destination, grant, then the message
  output agent_vec_t              rdat_pending_o,
  input  grant_t                  rdat_grant_i,
  output logic                    rdat_valid_o,
  output slice_rdat_t             rdat_o,
  output agent_vec_t              rsp_pending_o,
  input  grant_t                  rsp_grant_i,
  output logic                    rsp_valid_o,
  output slice_rsp_t              rsp_o,
  output core_vec_t               snp_pending_o,
  input  grant_t                  snp_grant_i,
  output logic                    snp_valid_o,
  output slice_snp_t              snp_o,

  // AXI4 master
  output logic                    m_axi_awvalid_o,
  input  logic                    m_axi_awready_i,
  output axi_ax_t                 m_axi_aw_o,
  output logic                    m_axi_wvalid_o,
  input  logic                    m_axi_wready_i,
  output axi_w_t                  m_axi_w_o,
  input  logic                    m_axi_bvalid_i,
  output logic                    m_axi_bready_o,
  input  axi_b_t                  m_axi_b_i,
  output logic                    m_axi_arvalid_o,
  input  logic                    m_axi_arready_i,
  output axi_ax_t                 m_axi_ar_o,
  input  logic                    m_axi_rvalid_i,
  output logic                    m_axi_rready_o,
  input  axi_r_t                  m_axi_r_i,

  // Monitor
  input  slice_cfg_t              cfg_i,
  input  slice_inject_t           inject_i,
  input  logic                    maint_valid_i,
  input  maint_req_t              maint_i,
  output logic                    maint_ready_o,
  output maint_done_t             maint_done_o,
  output victim_event_t           victim_event_o,
  output error_event_t            error_event_o,
  output logic                    init_done_o
);

endmodule
