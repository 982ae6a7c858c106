// Semnan last-level cache, top level

`include "smn_assert.svh"

module smn_llc_top
  import smn_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned SETS = 2048,
    parameter int unsigned TRACKERS = 48
) (
    input logic clk_i,
    input logic rst_ni,

    // Agent ports, cores 0 to 15 and the I/O agent at 16
    input  logic  [NumAgents-1:0] req_valid_i,
    input  req_t  [NumAgents-1:0] req_i,
    output logic  [NumAgents-1:0] req_credit_o,
    input  logic  [NumAgents-1:0] wdat_valid_i,
    input  wdat_t [NumAgents-1:0] wdat_i,
    output logic  [NumAgents-1:0] wdat_credit_o,
    input  logic  [ NumCores-1:0] srsp_valid_i,
    input  srsp_t [ NumCores-1:0] srsp_i,
    output logic  [ NumCores-1:0] srsp_credit_o,
    output logic  [NumAgents-1:0] rdat_valid_o,
    output rdat_t [NumAgents-1:0] rdat_o,
    input  logic  [NumAgents-1:0] rdat_ready_i,
    output logic  [NumAgents-1:0] rsp_valid_o,
    output rsp_t  [NumAgents-1:0] rsp_o,
    input  logic  [NumAgents-1:0] rsp_ready_i,
    output logic  [ NumCores-1:0] snp_valid_o,
    output snp_t  [ NumCores-1:0] snp_o,
    input  logic  [ NumCores-1:0] snp_ready_i,

    // AXI4 masters, one per slice
    output logic [NUM_SLICES-1:0]               m_axi_awvalid_o,
    input  logic [NUM_SLICES-1:0]               m_axi_awready_i,
    output logic [NUM_SLICES-1:0][  AxiIdW-1:0] m_axi_awid_o,
    output logic [NUM_SLICES-1:0][AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [NUM_SLICES-1:0][         7:0] m_axi_awlen_o,
    output logic [NUM_SLICES-1:0][         2:0] m_axi_awsize_o,
    output logic [NUM_SLICES-1:0][         1:0] m_axi_awburst_o,
    output logic [NUM_SLICES-1:0]               m_axi_wvalid_o,
    input  logic [NUM_SLICES-1:0]               m_axi_wready_i,
    output logic [NUM_SLICES-1:0][AxiDataW-1:0] m_axi_wdata_o,
    output logic [NUM_SLICES-1:0][AxiStrbW-1:0] m_axi_wstrb_o,
    output logic [NUM_SLICES-1:0]               m_axi_wlast_o,
    input  logic [NUM_SLICES-1:0]               m_axi_bvalid_i,
    output logic [NUM_SLICES-1:0]               m_axi_bready_o,
    input  logic [NUM_SLICES-1:0][  AxiIdW-1:0] m_axi_bid_i,
    input  logic [NUM_SLICES-1:0][         1:0] m_axi_bresp_i,
    output logic [NUM_SLICES-1:0]               m_axi_arvalid_o,
    input  logic [NUM_SLICES-1:0]               m_axi_arready_i,
    output logic [NUM_SLICES-1:0][  AxiIdW-1:0] m_axi_arid_o,
    output logic [NUM_SLICES-1:0][AxiAddrW-1:0] m_axi_araddr_o,
    output logic [NUM_SLICES-1:0][         7:0] m_axi_arlen_o,
    output logic [NUM_SLICES-1:0][         2:0] m_axi_arsize_o,
    output logic [NUM_SLICES-1:0][         1:0] m_axi_arburst_o,
    input  logic [NUM_SLICES-1:0]               m_axi_rvalid_i,
    output logic [NUM_SLICES-1:0]               m_axi_rready_o,
    input  logic [NUM_SLICES-1:0][  AxiIdW-1:0] m_axi_rid_i,
    input  logic [NUM_SLICES-1:0][AxiDataW-1:0] m_axi_rdata_i,
    input  logic [NUM_SLICES-1:0][         1:0] m_axi_rresp_i,
    input  logic [NUM_SLICES-1:0]               m_axi_rlast_i,

    // APB4 configuration
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [  ApbAddrW-1:0] paddr_i,
    input  logic [  ApbDataW-1:0] pwdata_i,
    input  logic [ApbDataW/8-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [  ApbDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // Interrupts
    output logic [NumCores-1:0] irq_core_o,
    output logic                irq_error_o
);

  // Router and slice side of the six networks
  logic          [NUM_SLICES-1:0]                                slice_req_valid;
  slice_req_t    [NUM_SLICES-1:0]                                slice_req;
  logic          [NUM_SLICES-1:0]                                slice_req_ready;
  logic          [NUM_SLICES-1:0][NumAgents-1:0][AllowanceW-1:0] slice_req_allowance;
  logic          [NUM_SLICES-1:0]                                slice_wdat_valid;
  slice_wdat_t   [NUM_SLICES-1:0]                                slice_wdat;
  logic          [NUM_SLICES-1:0]                                slice_wdat_ready;
  logic          [NUM_SLICES-1:0]                                slice_srsp_valid;
  slice_srsp_t   [NUM_SLICES-1:0]                                slice_srsp;
  logic          [NUM_SLICES-1:0]                                slice_srsp_ready;
  agent_vec_t    [NUM_SLICES-1:0]                                slice_rdat_pending;
  grant_t        [NUM_SLICES-1:0]                                slice_rdat_grant;
  logic          [NUM_SLICES-1:0]                                slice_rdat_valid;
  slice_rdat_t   [NUM_SLICES-1:0]                                slice_rdat;
  agent_vec_t    [NUM_SLICES-1:0]                                slice_rsp_pending;
  grant_t        [NUM_SLICES-1:0]                                slice_rsp_grant;
  logic          [NUM_SLICES-1:0]                                slice_rsp_valid;
  slice_rsp_t    [NUM_SLICES-1:0]                                slice_rsp;
  core_vec_t     [NUM_SLICES-1:0]                                slice_snp_pending;
  grant_t        [NUM_SLICES-1:0]                                slice_snp_grant;
  logic          [NUM_SLICES-1:0]                                slice_snp_valid;
  slice_snp_t    [NUM_SLICES-1:0]                                slice_snp;

  // Monitor side
  slice_cfg_t    [NUM_SLICES-1:0]                                slice_cfg;
  slice_inject_t [NUM_SLICES-1:0]                                slice_inject;
  logic          [NUM_SLICES-1:0]                                slice_maint_valid;
  maint_req_t    [NUM_SLICES-1:0]                                slice_maint;
  logic          [NUM_SLICES-1:0]                                slice_maint_ready;
  maint_done_t   [NUM_SLICES-1:0]                                slice_maint_done;
  victim_event_t [NUM_SLICES-1:0]                                slice_victim_event;
  error_event_t  [NUM_SLICES-1:0]                                slice_error_event;
  logic          [NUM_SLICES-1:0]                                slice_init_done;
  logic                                                          init_done_all;
  route_error_t                                                  route_error;

  // No port takes a transfer until every slice has initialized its tags
  assign init_done_all = &slice_init_done;

  smn_router #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_AGENTS(NumAgents)
  ) u_router (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .init_done_i          (init_done_all),
      .req_valid_i          (req_valid_i),
      .req_i                (req_i),
      .req_credit_o         (req_credit_o),
      .wdat_valid_i         (wdat_valid_i),
      .wdat_i               (wdat_i),
      .wdat_credit_o        (wdat_credit_o),
      .srsp_valid_i         (srsp_valid_i),
      .srsp_i               (srsp_i),
      .srsp_credit_o        (srsp_credit_o),
      .rdat_valid_o         (rdat_valid_o),
      .rdat_o               (rdat_o),
      .rdat_ready_i         (rdat_ready_i),
      .rsp_valid_o          (rsp_valid_o),
      .rsp_o                (rsp_o),
      .rsp_ready_i          (rsp_ready_i),
      .snp_valid_o          (snp_valid_o),
      .snp_o                (snp_o),
      .snp_ready_i          (snp_ready_i),
      .slice_req_valid_o    (slice_req_valid),
      .slice_req_o          (slice_req),
      .slice_req_ready_i    (slice_req_ready),
      .slice_req_allowance_i(slice_req_allowance),
      .slice_wdat_valid_o   (slice_wdat_valid),
      .slice_wdat_o         (slice_wdat),
      .slice_wdat_ready_i   (slice_wdat_ready),
      .slice_srsp_valid_o   (slice_srsp_valid),
      .slice_srsp_o         (slice_srsp),
      .slice_srsp_ready_i   (slice_srsp_ready),
      .slice_rdat_pending_i (slice_rdat_pending),
      .slice_rdat_grant_o   (slice_rdat_grant),
      .slice_rdat_valid_i   (slice_rdat_valid),
      .slice_rdat_i         (slice_rdat),
      .slice_rsp_pending_i  (slice_rsp_pending),
      .slice_rsp_grant_o    (slice_rsp_grant),
      .slice_rsp_valid_i    (slice_rsp_valid),
      .slice_rsp_i          (slice_rsp),
      .slice_snp_pending_i  (slice_snp_pending),
      .slice_snp_grant_o    (slice_snp_grant),
      .slice_snp_valid_i    (slice_snp_valid),
      .slice_snp_i          (slice_snp),
      .route_error_o        (route_error)
  );

  // Handshakes at the agent ports of messages that ask for an answer, and
  // the slice of each as one bit of a slice vector. A slice's report of a
  // take is then one AND of an agent port's two terms, and none of the
  // compares is repeated per slice.
  //
  // RSP and RDAT messages that ask for an answer are a DBIDResp, the Comp in
  // E of a CleanUnique, and the last beat of a grant in S or E. A line whose
  // memory read failed carries I and ErrData, so it passes here whether or
  // not a CompAck follows, and the slice tells it apart by transaction ID.
  // The Comp and data of other requests and the state I answer to a late
  // stash accept ask for nothing and are left out.
  logic [NumCores-1:0] snp_asks;
  logic [NumAgents-1:0] rsp_asks, rdat_asks;
  logic [NumCores-1:0][NUM_SLICES-1:0] snp_from;
  logic [NumAgents-1:0][NUM_SLICES-1:0] rsp_from, rdat_from;

  function automatic logic [NUM_SLICES-1:0] slice_bits(slice_id_t slice);
    logic [NUM_SLICES-1:0] bits;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      bits[s] = (slice == slice_id_t'(s));
    end
    return bits;
  endfunction

  for (genvar c = 0; c < NumCores; c++) begin : g_snp_asks
    assign snp_asks[c] = snp_valid_o[c] && snp_ready_i[c];
    assign snp_from[c] = slice_bits(snp_o[c].slice);

    `SMN_ASSERT(SnpFromOneSlice, snp_valid_o[c] |-> $onehot(snp_from[c]))
  end

  for (genvar a = 0; a < NumAgents; a++) begin : g_answer_asks
    assign rsp_asks[a] = rsp_valid_o[a] && rsp_ready_i[a]
        && ((rsp_o[a].kind == RspDbidResp) || (rsp_o[a].state == PrivE));
    assign rsp_from[a] = slice_bits(rsp_o[a].slice);
    assign rdat_asks[a] = rdat_valid_o[a] && rdat_ready_i[a] && rdat_o[a].last
        && ((rdat_o[a].state != PrivI) || (!rdat_o[a].stash && (rdat_o[a].err == ErrData)));
    assign rdat_from[a] = slice_bits(rdat_o[a].slice);

    `SMN_ASSERT(RspFromOneSlice, rsp_valid_o[a] |-> $onehot(rsp_from[a]))
    `SMN_ASSERT(RdatFromOneSlice, rdat_valid_o[a] |-> $onehot(rdat_from[a]))
  end

  // Slices, each with its own AXI4 master
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    axi_ax_t aw, ar;
    axi_w_t w;
    axi_b_t b;
    axi_r_t r;
    smn_slice_pkg::taken_t [NumCores-1:0] snp_taken;
    smn_slice_pkg::taken_t [NumAgents-1:0] rsp_taken;
    smn_slice_pkg::rdat_taken_t [NumAgents-1:0] rdat_taken;

    // A slice's wait for an answer starts at these reports
    for (genvar c = 0; c < NumCores; c++) begin : g_taken
      assign snp_taken[c].valid   = snp_asks[c] && snp_from[c][s];
      assign snp_taken[c].tracker = snp_o[c].handle.tracker;
    end

    for (genvar a = 0; a < NumAgents; a++) begin : g_answer_taken
      assign rsp_taken[a].valid = rsp_asks[a] && rsp_from[a][s];
      assign rsp_taken[a].tracker = rsp_o[a].handle.tracker;
      assign rdat_taken[a].valid = rdat_asks[a] && rdat_from[a][s];
      assign rdat_taken[a].stash = rdat_o[a].stash;
      assign rdat_taken[a].txn_id = rdat_o[a].txn_id;
      assign rdat_taken[a].tracker = rdat_o[a].handle.tracker;
    end

    smn_slice #(
        .NUM_SLICES (NUM_SLICES),
        .SETS       (SETS),
        .TRACKERS   (TRACKERS),
        .SLICE_INDEX(s)
    ) u_slice (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .req_valid_i    (slice_req_valid[s]),
        .req_i          (slice_req[s]),
        .req_ready_o    (slice_req_ready[s]),
        .req_allowance_o(slice_req_allowance[s]),
        .wdat_valid_i   (slice_wdat_valid[s]),
        .wdat_i         (slice_wdat[s]),
        .wdat_ready_o   (slice_wdat_ready[s]),
        .srsp_valid_i   (slice_srsp_valid[s]),
        .srsp_i         (slice_srsp[s]),
        .srsp_ready_o   (slice_srsp_ready[s]),
        .rdat_pending_o (slice_rdat_pending[s]),
        .rdat_grant_i   (slice_rdat_grant[s]),
        .rdat_valid_o   (slice_rdat_valid[s]),
        .rdat_o         (slice_rdat[s]),
        .rsp_pending_o  (slice_rsp_pending[s]),
        .rsp_grant_i    (slice_rsp_grant[s]),
        .rsp_valid_o    (slice_rsp_valid[s]),
        .rsp_o          (slice_rsp[s]),
        .snp_pending_o  (slice_snp_pending[s]),
        .snp_grant_i    (slice_snp_grant[s]),
        .snp_valid_o    (slice_snp_valid[s]),
        .snp_o          (slice_snp[s]),
        .snp_taken_i    (snp_taken),
        .rsp_taken_i    (rsp_taken),
        .rdat_taken_i   (rdat_taken),
        .m_axi_awvalid_o(m_axi_awvalid_o[s]),
        .m_axi_awready_i(m_axi_awready_i[s]),
        .m_axi_aw_o     (aw),
        .m_axi_wvalid_o (m_axi_wvalid_o[s]),
        .m_axi_wready_i (m_axi_wready_i[s]),
        .m_axi_w_o      (w),
        .m_axi_bvalid_i (m_axi_bvalid_i[s]),
        .m_axi_bready_o (m_axi_bready_o[s]),
        .m_axi_b_i      (b),
        .m_axi_arvalid_o(m_axi_arvalid_o[s]),
        .m_axi_arready_i(m_axi_arready_i[s]),
        .m_axi_ar_o     (ar),
        .m_axi_rvalid_i (m_axi_rvalid_i[s]),
        .m_axi_rready_o (m_axi_rready_o[s]),
        .m_axi_r_i      (r),
        .cfg_i          (slice_cfg[s]),
        .inject_i       (slice_inject[s]),
        .maint_valid_i  (slice_maint_valid[s]),
        .maint_i        (slice_maint[s]),
        .maint_ready_o  (slice_maint_ready[s]),
        .maint_done_o   (slice_maint_done[s]),
        .victim_event_o (slice_victim_event[s]),
        .error_event_o  (slice_error_event[s]),
        .init_done_o    (slice_init_done[s])
    );

    // AXI structs to the flat top-level signals
    assign m_axi_awid_o[s] = aw.id;
    assign m_axi_awaddr_o[s] = aw.addr;
    assign m_axi_awlen_o[s] = aw.len;
    assign m_axi_awsize_o[s] = aw.size;
    assign m_axi_awburst_o[s] = aw.burst;
    assign m_axi_wdata_o[s] = w.data;
    assign m_axi_wstrb_o[s] = w.strb;
    assign m_axi_wlast_o[s] = w.last;
    assign b.id = m_axi_bid_i[s];
    assign b.resp = m_axi_bresp_i[s];
    assign m_axi_arid_o[s] = ar.id;
    assign m_axi_araddr_o[s] = ar.addr;
    assign m_axi_arlen_o[s] = ar.len;
    assign m_axi_arsize_o[s] = ar.size;
    assign m_axi_arburst_o[s] = ar.burst;
    assign r.id = m_axi_rid_i[s];
    assign r.data = m_axi_rdata_i[s];
    assign r.resp = m_axi_rresp_i[s];
    assign r.last = m_axi_rlast_i[s];
  end

  smn_monitor #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS),
      .TRACKERS  (TRACKERS)
  ) u_monitor (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .init_done_i   (slice_init_done),
      .cfg_o         (slice_cfg),
      .inject_o      (slice_inject),
      .maint_valid_o (slice_maint_valid),
      .maint_o       (slice_maint),
      .maint_ready_i (slice_maint_ready),
      .maint_done_i  (slice_maint_done),
      .victim_event_i(slice_victim_event),
      .error_event_i (slice_error_event),
      .route_error_i (route_error),
      .irq_core_o    (irq_core_o),
      .irq_error_o   (irq_error_o)
  );

endmodule
