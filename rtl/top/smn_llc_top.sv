// Semnan last-level cache, top level

module smn_llc_top
  import smn_pkg::*;
#(
  parameter int unsigned NUM_SLICES = 16,
  parameter int unsigned SETS = 2048,
  parameter int unsigned TRACKERS = 48
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // Agent ports, cores 0 to 15 and the I/O agent at 16
  input  logic        [NumAgents-1:0]            req_valid_i,
  input  req_t        [NumAgents-1:0]            req_i,
  output logic        [NumAgents-1:0]            req_credit_o,
  input  logic        [NumAgents-1:0]            wdat_valid_i,
  input  wdat_t       [NumAgents-1:0]            wdat_i,
  output logic        [NumAgents-1:0]            wdat_credit_o,
  input  logic        [NumCores-1:0]             srsp_valid_i,
  input  srsp_t       [NumCores-1:0]             srsp_i,
  output logic        [NumCores-1:0]             srsp_credit_o,
  output logic        [NumAgents-1:0]            rdat_valid_o,
  output rdat_t       [NumAgents-1:0]            rdat_o,
  input  logic        [NumAgents-1:0]            rdat_ready_i,
  output logic        [NumAgents-1:0]            rsp_valid_o,
  output rsp_t        [NumAgents-1:0]            rsp_o,
  input  logic        [NumAgents-1:0]            rsp_ready_i,
  output logic        [NumCores-1:0]             snp_valid_o,
  output snp_t        [NumCores-1:0]             snp_o,
  input  logic        [NumCores-1:0]             snp_ready_i,

  // AXI4 masters, one per slice
  output logic        [NUM_SLICES-1:0]           m_axi_awvalid_o,
  input  logic        [NUM_SLICES-1:0]           m_axi_awready_i,
  output logic        [NUM_SLICES-1:0][AxiIdW-1:0]   m_axi_awid_o,
  output logic        [NUM_SLICES-1:0][AxiAddrW-1:0] m_axi_awaddr_o,
  output logic        [NUM_SLICES-1:0][7:0]      m_axi_awlen_o,
  output logic        [NUM_SLICES-1:0][2:0]      m_axi_awsize_o,
  output logic        [NUM_SLICES-1:0][1:0]      m_axi_awburst_o,
  output logic        [NUM_SLICES-1:0]           m_axi_wvalid_o,
  input  logic        [NUM_SLICES-1:0]           m_axi_wready_i,
  output logic        [NUM_SLICES-1:0][AxiDataW-1:0] m_axi_wdata_o,
  output logic        [NUM_SLICES-1:0][AxiStrbW-1:0] m_axi_wstrb_o,
  output logic        [NUM_SLICES-1:0]           m_axi_wlast_o,
  input  logic        [NUM_SLICES-1:0]           m_axi_bvalid_i,
  output logic        [NUM_SLICES-1:0]           m_axi_bready_o,
  input  logic        [NUM_SLICES-1:0][AxiIdW-1:0]   m_axi_bid_i,
  input  logic        [NUM_SLICES-1:0][1:0]      m_axi_bresp_i,
  output logic        [NUM_SLICES-1:0]           m_axi_arvalid_o,
  input  logic        [NUM_SLICES-1:0]           m_axi_arready_i,
  output logic        [NUM_SLICES-1:0][AxiIdW-1:0]   m_axi_arid_o,
  output logic        [NUM_SLICES-1:0][AxiAddrW-1:0] m_axi_araddr_o,
  output logic        [NUM_SLICES-1:0][7:0]      m_axi_arlen_o,
  output logic        [NUM_SLICES-1:0][2:0]      m_axi_arsize_o,
  output logic        [NUM_SLICES-1:0][1:0]      m_axi_arburst_o,
  input  logic        [NUM_SLICES-1:0]           m_axi_rvalid_i,
  output logic        [NUM_SLICES-1:0]           m_axi_rready_o,
  input  logic        [NUM_SLICES-1:0][AxiIdW-1:0]   m_axi_rid_i,
  input  logic        [NUM_SLICES-1:0][AxiDataW-1:0] m_axi_rdata_i,
  input  logic        [NUM_SLICES-1:0][1:0]      m_axi_rresp_i,
  input  logic        [NUM_SLICES-1:0]           m_axi_rlast_i,

  // APB4 configuration
  input  logic                                   psel_i,
  input  logic                                   penable_i,
  input  logic                                   pwrite_i,
  input  logic        [ApbAddrW-1:0]             paddr_i,
  input  logic        [ApbDataW-1:0]             pwdata_i,
  input  logic        [ApbDataW/8-1:0]           pstrb_i,
  input  logic        [2:0]                      pprot_i,
  output logic        [ApbDataW-1:0]             prdata_o,
  output logic                                   pready_o,
  output logic                                   pslverr_o,

  // Interrupts
  output logic        [NumCores-1:0]             irq_core_o,
  output logic                                   irq_error_o
);

endmodule
