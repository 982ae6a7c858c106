// Control outputs of the synthesized top after a reset from unknown state

module smn_gates_reset_tb
  import smn_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 4,
    parameter int unsigned SETS = 256,
    parameter int unsigned TRACKERS = 48
);

  localparam int unsigned ResetCycles = 10;
  localparam int unsigned CheckCycles = 50;

  logic                                 clk;
  logic                                 rst_n;

  // Agent side
  logic  [ NumAgents-1:0]               req_valid;
  req_t  [ NumAgents-1:0]               req;
  logic  [ NumAgents-1:0]               req_credit;
  logic  [ NumAgents-1:0]               wdat_valid;
  wdat_t [ NumAgents-1:0]               wdat;
  logic  [ NumAgents-1:0]               wdat_credit;
  logic  [  NumCores-1:0]               srsp_valid;
  srsp_t [  NumCores-1:0]               srsp;
  logic  [  NumCores-1:0]               srsp_credit;
  logic  [ NumAgents-1:0]               rdat_valid;
  rdat_t [ NumAgents-1:0]               rdat;
  logic  [ NumAgents-1:0]               rdat_ready;
  logic  [ NumAgents-1:0]               rsp_valid;
  rsp_t  [ NumAgents-1:0]               rsp;
  logic  [ NumAgents-1:0]               rsp_ready;
  logic  [  NumCores-1:0]               snp_valid;
  snp_t  [  NumCores-1:0]               snp;
  logic  [  NumCores-1:0]               snp_ready;

  // Memory side
  logic  [NUM_SLICES-1:0]               awvalid;
  logic  [NUM_SLICES-1:0]               awready;
  logic  [NUM_SLICES-1:0][  AxiIdW-1:0] awid;
  logic  [NUM_SLICES-1:0][AxiAddrW-1:0] awaddr;
  logic  [NUM_SLICES-1:0][         7:0] awlen;
  logic  [NUM_SLICES-1:0][         2:0] awsize;
  logic  [NUM_SLICES-1:0][         1:0] awburst;
  logic  [NUM_SLICES-1:0]               wvalid;
  logic  [NUM_SLICES-1:0]               wready;
  logic  [NUM_SLICES-1:0][AxiDataW-1:0] wdata;
  logic  [NUM_SLICES-1:0][AxiStrbW-1:0] wstrb;
  logic  [NUM_SLICES-1:0]               wlast;
  logic  [NUM_SLICES-1:0]               bvalid;
  logic  [NUM_SLICES-1:0]               bready;
  logic  [NUM_SLICES-1:0][  AxiIdW-1:0] bid;
  logic  [NUM_SLICES-1:0][         1:0] bresp;
  logic  [NUM_SLICES-1:0]               arvalid;
  logic  [NUM_SLICES-1:0]               arready;
  logic  [NUM_SLICES-1:0][  AxiIdW-1:0] arid;
  logic  [NUM_SLICES-1:0][AxiAddrW-1:0] araddr;
  logic  [NUM_SLICES-1:0][         7:0] arlen;
  logic  [NUM_SLICES-1:0][         2:0] arsize;
  logic  [NUM_SLICES-1:0][         1:0] arburst;
  logic  [NUM_SLICES-1:0]               rvalid;
  logic  [NUM_SLICES-1:0]               rready;
  logic  [NUM_SLICES-1:0][  AxiIdW-1:0] rid;
  logic  [NUM_SLICES-1:0][AxiDataW-1:0] rdata;
  logic  [NUM_SLICES-1:0][         1:0] rresp;
  logic  [NUM_SLICES-1:0]               rlast;

  // APB and interrupts
  logic                                 psel;
  logic                                 penable;
  logic                                 pwrite;
  logic  [  ApbAddrW-1:0]               paddr;
  logic  [  ApbDataW-1:0]               pwdata;
  logic  [ApbDataW/8-1:0]               pstrb;
  logic  [           2:0]               pprot;
  logic  [  ApbDataW-1:0]               prdata;
  logic                                 pready;
  logic                                 pslverr;
  logic  [  NumCores-1:0]               irq_core;
  logic                                 irq_error;

  smn_llc_top #(
      .NUM_SLICES(NUM_SLICES),
      .SETS(SETS),
      .TRACKERS(TRACKERS)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_valid_i    (req_valid),
      .req_i          (req),
      .req_credit_o   (req_credit),
      .wdat_valid_i   (wdat_valid),
      .wdat_i         (wdat),
      .wdat_credit_o  (wdat_credit),
      .srsp_valid_i   (srsp_valid),
      .srsp_i         (srsp),
      .srsp_credit_o  (srsp_credit),
      .rdat_valid_o   (rdat_valid),
      .rdat_o         (rdat),
      .rdat_ready_i   (rdat_ready),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .rsp_ready_i    (rsp_ready),
      .snp_valid_o    (snp_valid),
      .snp_o          (snp),
      .snp_ready_i    (snp_ready),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_core_o     (irq_core),
      .irq_error_o    (irq_error)
  );

  // Idle inputs
  initial begin
    {req_valid, req, wdat_valid, wdat, srsp_valid, srsp} = '0;
    {rdat_ready, rsp_ready, snp_ready} = '0;
    {awready, wready, bvalid, bid, bresp, arready, rvalid, rid, rdata, rresp, rlast} = '0;
    {psel, penable, pwrite, paddr, pwdata, pstrb, pprot} = '0;
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic bit controls_known();
    return !$isunknown({req_credit, wdat_credit, srsp_credit, rdat_valid, rsp_valid, snp_valid}) &&
        !$isunknown({awvalid, wvalid, bready, arvalid, rready}) &&
        !$isunknown({pready, pslverr, irq_core, irq_error});
  endfunction

  // Reset, then every control output must be known on every edge
  initial begin
    int unsigned unknown_cycles;
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n = 1'b1;
    unknown_cycles = 0;
    repeat (CheckCycles) begin
      @(posedge clk);
      #0.5;
      if (!controls_known()) begin
        unknown_cycles++;
        $display("unknown control outputs: credits %b %b %b, valids %b %b %b", req_credit,
                 wdat_credit, srsp_credit, rdat_valid, rsp_valid, snp_valid);
        $display("  AXI %b %b %b %b %b, APB %b %b, irq %b %b", awvalid, wvalid, bready, arvalid,
                 rready, pready, pslverr, irq_core, irq_error);
      end
    end
    if (unknown_cycles != 0) begin
      $error("control outputs unknown in %0d of %0d cycles after reset", unknown_cycles,
             CheckCycles);
    end else begin
      $display("control outputs known in all %0d cycles after reset", CheckCycles);
    end
    $finish;
  end

endmodule
