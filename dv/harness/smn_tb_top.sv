// Flat per-agent and per-slice signals around smn_llc_top for the Python testbench

`define SMN_TB_AGENT(n) \
  logic [$bits(req_t)-1:0] a``n``_req; \
  logic [$bits(wdat_t)-1:0] a``n``_wdat; \
  logic [$bits(rdat_t)-1:0] a``n``_rdat; \
  logic [$bits(rsp_t)-1:0] a``n``_rsp; \
  assign req_packed[n] = a``n``_req; \
  assign wdat_packed[n] = a``n``_wdat; \
  assign a``n``_rdat = rdat_packed[n]; \
  assign a``n``_rsp = rsp_packed[n];

`define SMN_TB_CORE(n) \
  `SMN_TB_AGENT(n) \
  logic [$bits(srsp_t)-1:0] a``n``_srsp; \
  logic [$bits(snp_t)-1:0] a``n``_snp; \
  assign srsp_packed[n] = a``n``_srsp; \
  assign a``n``_snp = snp_packed[n];

`define SMN_TB_SLICE(s) \
  logic m``s``_axi_awvalid, m``s``_axi_awready; \
  logic [AxiIdW-1:0] m``s``_axi_awid; \
  logic [AxiAddrW-1:0] m``s``_axi_awaddr; \
  logic [7:0] m``s``_axi_awlen; \
  logic [2:0] m``s``_axi_awsize; \
  logic [1:0] m``s``_axi_awburst; \
  logic m``s``_axi_wvalid, m``s``_axi_wready; \
  logic [AxiDataW-1:0] m``s``_axi_wdata; \
  logic [AxiStrbW-1:0] m``s``_axi_wstrb; \
  logic m``s``_axi_wlast; \
  logic m``s``_axi_bvalid, m``s``_axi_bready; \
  logic [AxiIdW-1:0] m``s``_axi_bid; \
  logic [1:0] m``s``_axi_bresp; \
  logic m``s``_axi_arvalid, m``s``_axi_arready; \
  logic [AxiIdW-1:0] m``s``_axi_arid; \
  logic [AxiAddrW-1:0] m``s``_axi_araddr; \
  logic [7:0] m``s``_axi_arlen; \
  logic [2:0] m``s``_axi_arsize; \
  logic [1:0] m``s``_axi_arburst; \
  logic m``s``_axi_rvalid, m``s``_axi_rready; \
  logic [AxiIdW-1:0] m``s``_axi_rid; \
  logic [AxiDataW-1:0] m``s``_axi_rdata; \
  logic [1:0] m``s``_axi_rresp; \
  logic m``s``_axi_rlast; \
  if (s < NUM_SLICES) begin : g_slice_``s \
    assign m``s``_axi_awvalid = m_axi_awvalid[s]; \
    assign m``s``_axi_awid = m_axi_awid[s]; \
    assign m``s``_axi_awaddr = m_axi_awaddr[s]; \
    assign m``s``_axi_awlen = m_axi_awlen[s]; \
    assign m``s``_axi_awsize = m_axi_awsize[s]; \
    assign m``s``_axi_awburst = m_axi_awburst[s]; \
    assign m``s``_axi_wvalid = m_axi_wvalid[s]; \
    assign m``s``_axi_wdata = m_axi_wdata[s]; \
    assign m``s``_axi_wstrb = m_axi_wstrb[s]; \
    assign m``s``_axi_wlast = m_axi_wlast[s]; \
    assign m``s``_axi_bready = m_axi_bready[s]; \
    assign m``s``_axi_arvalid = m_axi_arvalid[s]; \
    assign m``s``_axi_arid = m_axi_arid[s]; \
    assign m``s``_axi_araddr = m_axi_araddr[s]; \
    assign m``s``_axi_arlen = m_axi_arlen[s]; \
    assign m``s``_axi_arsize = m_axi_arsize[s]; \
    assign m``s``_axi_arburst = m_axi_arburst[s]; \
    assign m``s``_axi_rready = m_axi_rready[s]; \
    assign m_axi_awready[s] = m``s``_axi_awready; \
    assign m_axi_wready[s] = m``s``_axi_wready; \
    assign m_axi_bvalid[s] = m``s``_axi_bvalid; \
    assign m_axi_bid[s] = m``s``_axi_bid; \
    assign m_axi_bresp[s] = m``s``_axi_bresp; \
    assign m_axi_arready[s] = m``s``_axi_arready; \
    assign m_axi_rvalid[s] = m``s``_axi_rvalid; \
    assign m_axi_rid[s] = m``s``_axi_rid; \
    assign m_axi_rdata[s] = m``s``_axi_rdata; \
    assign m_axi_rresp[s] = m``s``_axi_rresp; \
    assign m_axi_rlast[s] = m``s``_axi_rlast; \
  end else begin : g_unused_``s \
    assign m``s``_axi_awvalid = 1'b0; \
    assign m``s``_axi_awid = '0; \
    assign m``s``_axi_awaddr = '0; \
    assign m``s``_axi_awlen = '0; \
    assign m``s``_axi_awsize = '0; \
    assign m``s``_axi_awburst = '0; \
    assign m``s``_axi_wvalid = 1'b0; \
    assign m``s``_axi_wdata = '0; \
    assign m``s``_axi_wstrb = '0; \
    assign m``s``_axi_wlast = 1'b0; \
    assign m``s``_axi_bready = 1'b0; \
    assign m``s``_axi_arvalid = 1'b0; \
    assign m``s``_axi_arid = '0; \
    assign m``s``_axi_araddr = '0; \
    assign m``s``_axi_arlen = '0; \
    assign m``s``_axi_arsize = '0; \
    assign m``s``_axi_arburst = '0; \
    assign m``s``_axi_rready = 1'b0; \
  end

module smn_tb_top
  import smn_pkg::*;
#(
  parameter int unsigned NUM_SLICES = 4,
  parameter int unsigned SETS = 256,
  parameter int unsigned TRACKERS = 48
);

  // Clock, reset and the bit vectors, driven and read whole
  logic clk;
  logic rst_n;
  logic [NumAgents-1:0] req_valid;
  logic [NumAgents-1:0] req_credit;
  logic [NumAgents-1:0] wdat_valid;
  logic [NumAgents-1:0] wdat_credit;
  logic [NumCores-1:0] srsp_valid;
  logic [NumCores-1:0] srsp_credit;
  logic [NumAgents-1:0] rdat_valid;
  logic [NumAgents-1:0] rdat_ready;
  logic [NumAgents-1:0] rsp_valid;
  logic [NumAgents-1:0] rsp_ready;
  logic [NumCores-1:0] snp_valid;
  logic [NumCores-1:0] snp_ready;

  // Message arrays
  req_t [NumAgents-1:0] req_packed;
  wdat_t [NumAgents-1:0] wdat_packed;
  srsp_t [NumCores-1:0] srsp_packed;
  rdat_t [NumAgents-1:0] rdat_packed;
  rsp_t [NumAgents-1:0] rsp_packed;
  snp_t [NumCores-1:0] snp_packed;

  // AXI arrays
  logic [NUM_SLICES-1:0] m_axi_awvalid, m_axi_awready;
  logic [NUM_SLICES-1:0][AxiIdW-1:0] m_axi_awid;
  logic [NUM_SLICES-1:0][AxiAddrW-1:0] m_axi_awaddr;
  logic [NUM_SLICES-1:0][7:0] m_axi_awlen;
  logic [NUM_SLICES-1:0][2:0] m_axi_awsize;
  logic [NUM_SLICES-1:0][1:0] m_axi_awburst;
  logic [NUM_SLICES-1:0] m_axi_wvalid, m_axi_wready;
  logic [NUM_SLICES-1:0][AxiDataW-1:0] m_axi_wdata;
  logic [NUM_SLICES-1:0][AxiStrbW-1:0] m_axi_wstrb;
  logic [NUM_SLICES-1:0] m_axi_wlast;
  logic [NUM_SLICES-1:0] m_axi_bvalid, m_axi_bready;
  logic [NUM_SLICES-1:0][AxiIdW-1:0] m_axi_bid;
  logic [NUM_SLICES-1:0][1:0] m_axi_bresp;
  logic [NUM_SLICES-1:0] m_axi_arvalid, m_axi_arready;
  logic [NUM_SLICES-1:0][AxiIdW-1:0] m_axi_arid;
  logic [NUM_SLICES-1:0][AxiAddrW-1:0] m_axi_araddr;
  logic [NUM_SLICES-1:0][7:0] m_axi_arlen;
  logic [NUM_SLICES-1:0][2:0] m_axi_arsize;
  logic [NUM_SLICES-1:0][1:0] m_axi_arburst;
  logic [NUM_SLICES-1:0] m_axi_rvalid, m_axi_rready;
  logic [NUM_SLICES-1:0][AxiIdW-1:0] m_axi_rid;
  logic [NUM_SLICES-1:0][AxiDataW-1:0] m_axi_rdata;
  logic [NUM_SLICES-1:0][1:0] m_axi_rresp;
  logic [NUM_SLICES-1:0] m_axi_rlast;

  // APB and interrupts
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [ApbDataW/8-1:0] pstrb;
  logic [2:0] pprot;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic [NumCores-1:0] irq_core;
  logic irq_error;

  `SMN_TB_CORE(0)
  `SMN_TB_CORE(1)
  `SMN_TB_CORE(2)
  `SMN_TB_CORE(3)
  `SMN_TB_CORE(4)
  `SMN_TB_CORE(5)
  `SMN_TB_CORE(6)
  `SMN_TB_CORE(7)
  `SMN_TB_CORE(8)
  `SMN_TB_CORE(9)
  `SMN_TB_CORE(10)
  `SMN_TB_CORE(11)
  `SMN_TB_CORE(12)
  `SMN_TB_CORE(13)
  `SMN_TB_CORE(14)
  `SMN_TB_CORE(15)
  `SMN_TB_AGENT(16)

  `SMN_TB_SLICE(0)
  `SMN_TB_SLICE(1)
  `SMN_TB_SLICE(2)
  `SMN_TB_SLICE(3)
  `SMN_TB_SLICE(4)
  `SMN_TB_SLICE(5)
  `SMN_TB_SLICE(6)
  `SMN_TB_SLICE(7)
  `SMN_TB_SLICE(8)
  `SMN_TB_SLICE(9)
  `SMN_TB_SLICE(10)
  `SMN_TB_SLICE(11)
  `SMN_TB_SLICE(12)
  `SMN_TB_SLICE(13)
  `SMN_TB_SLICE(14)
  `SMN_TB_SLICE(15)

  smn_llc_top #(
    .NUM_SLICES(NUM_SLICES),
    .SETS(SETS),
    .TRACKERS(TRACKERS)
  ) u_dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .req_valid_i(req_valid),
    .req_i(req_packed),
    .req_credit_o(req_credit),
    .wdat_valid_i(wdat_valid),
    .wdat_i(wdat_packed),
    .wdat_credit_o(wdat_credit),
    .srsp_valid_i(srsp_valid),
    .srsp_i(srsp_packed),
    .srsp_credit_o(srsp_credit),
    .rdat_valid_o(rdat_valid),
    .rdat_o(rdat_packed),
    .rdat_ready_i(rdat_ready),
    .rsp_valid_o(rsp_valid),
    .rsp_o(rsp_packed),
    .rsp_ready_i(rsp_ready),
    .snp_valid_o(snp_valid),
    .snp_o(snp_packed),
    .snp_ready_i(snp_ready),
    .m_axi_awvalid_o(m_axi_awvalid),
    .m_axi_awready_i(m_axi_awready),
    .m_axi_awid_o(m_axi_awid),
    .m_axi_awaddr_o(m_axi_awaddr),
    .m_axi_awlen_o(m_axi_awlen),
    .m_axi_awsize_o(m_axi_awsize),
    .m_axi_awburst_o(m_axi_awburst),
    .m_axi_wvalid_o(m_axi_wvalid),
    .m_axi_wready_i(m_axi_wready),
    .m_axi_wdata_o(m_axi_wdata),
    .m_axi_wstrb_o(m_axi_wstrb),
    .m_axi_wlast_o(m_axi_wlast),
    .m_axi_bvalid_i(m_axi_bvalid),
    .m_axi_bready_o(m_axi_bready),
    .m_axi_bid_i(m_axi_bid),
    .m_axi_bresp_i(m_axi_bresp),
    .m_axi_arvalid_o(m_axi_arvalid),
    .m_axi_arready_i(m_axi_arready),
    .m_axi_arid_o(m_axi_arid),
    .m_axi_araddr_o(m_axi_araddr),
    .m_axi_arlen_o(m_axi_arlen),
    .m_axi_arsize_o(m_axi_arsize),
    .m_axi_arburst_o(m_axi_arburst),
    .m_axi_rvalid_i(m_axi_rvalid),
    .m_axi_rready_o(m_axi_rready),
    .m_axi_rid_i(m_axi_rid),
    .m_axi_rdata_i(m_axi_rdata),
    .m_axi_rresp_i(m_axi_rresp),
    .m_axi_rlast_i(m_axi_rlast),
    .psel_i(psel),
    .penable_i(penable),
    .pwrite_i(pwrite),
    .paddr_i(paddr),
    .pwdata_i(pwdata),
    .pstrb_i(pstrb),
    .pprot_i(pprot),
    .prdata_o(prdata),
    .pready_o(pready),
    .pslverr_o(pslverr),
    .irq_core_o(irq_core),
    .irq_error_o(irq_error)
  );

endmodule

`undef SMN_TB_SLICE
`undef SMN_TB_CORE
`undef SMN_TB_AGENT
