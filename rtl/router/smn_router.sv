// Router between the agent ports and the slices
//
// Six networks run side by side so that no message waits behind another
// kind: REQ, WDAT and SRSP inbound with credits, RDAT, RSP and SNP outbound
// with a pending, grant and stream handshake toward the slices and
// valid/ready toward the agents. Requests go to the slice given by the hash
// of their line address, and WDAT and SRSP to the slice named in the message.
// The last agent is the I/O port, which has no SRSP or SNP channel. Agent
// numbers inside the router are as wide as NUM_AGENTS needs, and the slice
// side carries them in the package's wider fields.

`include "smn_assert.svh"

module smn_router
  import smn_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned NUM_AGENTS = NumAgents,
    localparam int unsigned Cores = NUM_AGENTS - 1,
    localparam int unsigned AgentBits = $clog2(NUM_AGENTS),
    localparam int unsigned CoreBits = $clog2(Cores)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Agent ports
    input  logic  [NUM_AGENTS-1:0] req_valid_i,
    input  req_t  [NUM_AGENTS-1:0] req_i,
    output logic  [NUM_AGENTS-1:0] req_credit_o,
    input  logic  [NUM_AGENTS-1:0] wdat_valid_i,
    input  wdat_t [NUM_AGENTS-1:0] wdat_i,
    output logic  [NUM_AGENTS-1:0] wdat_credit_o,
    input  logic  [     Cores-1:0] srsp_valid_i,
    input  srsp_t [     Cores-1:0] srsp_i,
    output logic  [     Cores-1:0] srsp_credit_o,
    output logic  [NUM_AGENTS-1:0] rdat_valid_o,
    output rdat_t [NUM_AGENTS-1:0] rdat_o,
    input  logic  [NUM_AGENTS-1:0] rdat_ready_i,
    output logic  [NUM_AGENTS-1:0] rsp_valid_o,
    output rsp_t  [NUM_AGENTS-1:0] rsp_o,
    input  logic  [NUM_AGENTS-1:0] rsp_ready_i,
    output logic  [     Cores-1:0] snp_valid_o,
    output snp_t  [     Cores-1:0] snp_o,
    input  logic  [     Cores-1:0] snp_ready_i,

    // Slices
    output logic        [NUM_SLICES-1:0]                                 slice_req_valid_o,
    output slice_req_t  [NUM_SLICES-1:0]                                 slice_req_o,
    input  logic        [NUM_SLICES-1:0]                                 slice_req_ready_i,
    input  logic        [NUM_SLICES-1:0][NUM_AGENTS-1:0][AllowanceW-1:0] slice_req_allowance_i,
    output logic        [NUM_SLICES-1:0]                                 slice_wdat_valid_o,
    output slice_wdat_t [NUM_SLICES-1:0]                                 slice_wdat_o,
    input  logic        [NUM_SLICES-1:0]                                 slice_wdat_ready_i,
    output logic        [NUM_SLICES-1:0]                                 slice_srsp_valid_o,
    output slice_srsp_t [NUM_SLICES-1:0]                                 slice_srsp_o,
    input  logic        [NUM_SLICES-1:0]                                 slice_srsp_ready_i,
    input  logic        [NUM_SLICES-1:0][NUM_AGENTS-1:0]                 slice_rdat_pending_i,
    output grant_t      [NUM_SLICES-1:0]                                 slice_rdat_grant_o,
    input  logic        [NUM_SLICES-1:0]                                 slice_rdat_valid_i,
    input  slice_rdat_t [NUM_SLICES-1:0]                                 slice_rdat_i,
    input  logic        [NUM_SLICES-1:0][NUM_AGENTS-1:0]                 slice_rsp_pending_i,
    output grant_t      [NUM_SLICES-1:0]                                 slice_rsp_grant_o,
    input  logic        [NUM_SLICES-1:0]                                 slice_rsp_valid_i,
    input  slice_rsp_t  [NUM_SLICES-1:0]                                 slice_rsp_i,
    input  logic        [NUM_SLICES-1:0][     Cores-1:0]                 slice_snp_pending_i,
    output grant_t      [NUM_SLICES-1:0]                                 slice_snp_grant_o,
    input  logic        [NUM_SLICES-1:0]                                 slice_snp_valid_i,
    input  slice_snp_t  [NUM_SLICES-1:0]                                 slice_snp_i,

    // Monitor
    output route_error_t route_error_o
);

  // The AND of every slice's flag is formed at the top and crosses the LLC,
  // so we register it before it reaches the credit counters of every port.
  // Credits then start one cycle after the last slice is done.
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_i;
    end
  end

  // REQ
  smn_router_req #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_AGENTS(NUM_AGENTS)
  ) u_req (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_i      (init_done_q),
      .req_valid_i      (req_valid_i),
      .req_i            (req_i),
      .req_credit_o     (req_credit_o),
      .slice_valid_o    (slice_req_valid_o),
      .slice_req_o      (slice_req_o),
      .slice_ready_i    (slice_req_ready_i),
      .slice_allowance_i(slice_req_allowance_i)
  );

  // WDAT
  slice_id_t [NUM_AGENTS-1:0] wdat_slice;
  logic [NUM_AGENTS-1:0] wdat_drop;
  slice_id_t [NUM_AGENTS-1:0] wdat_drop_slice;
  wdat_t [NUM_SLICES-1:0] wdat_out;
  logic [NUM_SLICES-1:0][AgentBits-1:0] wdat_port;

  for (genvar a = 0; a < NUM_AGENTS; a++) begin : g_wdat_slice
    assign wdat_slice[a] = wdat_i[a].slice;
  end

  smn_router_in_fifo #(
      .T         (wdat_t),
      .NUM_PORTS (NUM_AGENTS),
      .NUM_SLICES(NUM_SLICES),
      .DEPTH     (WdatCredits)
  ) u_wdat (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_i  (init_done_q),
      .valid_i      (wdat_valid_i),
      .data_i       (wdat_i),
      .slice_i      (wdat_slice),
      .credit_o     (wdat_credit_o),
      .drop_o       (wdat_drop),
      .drop_slice_o (wdat_drop_slice),
      .slice_valid_o(slice_wdat_valid_o),
      .slice_data_o (wdat_out),
      .slice_port_o (wdat_port),
      .slice_ready_i(slice_wdat_ready_i)
  );

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_wdat_out
    assign slice_wdat_o[s].wdat  = wdat_out[s];
    assign slice_wdat_o[s].agent = agent_id_t'(wdat_port[s]);
  end

  // SRSP
  slice_id_t [Cores-1:0] srsp_slice;
  logic [Cores-1:0] srsp_drop;
  slice_id_t [Cores-1:0] srsp_drop_slice;
  srsp_t [NUM_SLICES-1:0] srsp_out;
  logic [NUM_SLICES-1:0][CoreBits-1:0] srsp_port;

  for (genvar c = 0; c < Cores; c++) begin : g_srsp_slice
    assign srsp_slice[c] = srsp_i[c].slice;
  end

  smn_router_in_fifo #(
      .T         (srsp_t),
      .NUM_PORTS (Cores),
      .NUM_SLICES(NUM_SLICES),
      .DEPTH     (SrspCredits)
  ) u_srsp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_i  (init_done_q),
      .valid_i      (srsp_valid_i),
      .data_i       (srsp_i),
      .slice_i      (srsp_slice),
      .credit_o     (srsp_credit_o),
      .drop_o       (srsp_drop),
      .drop_slice_o (srsp_drop_slice),
      .slice_valid_o(slice_srsp_valid_o),
      .slice_data_o (srsp_out),
      .slice_port_o (srsp_port),
      .slice_ready_i(slice_srsp_ready_i)
  );

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_srsp_out
    assign slice_srsp_o[s].srsp = srsp_out[s];
    assign slice_srsp_o[s].core = core_id_t'(srsp_port[s]);
  end

  // RDAT
  smn_router_rdat #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_AGENTS(NUM_AGENTS)
  ) u_rdat (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pending_i    (slice_rdat_pending_i),
      .grant_o      (slice_rdat_grant_o),
      .slice_valid_i(slice_rdat_valid_i),
      .slice_rdat_i (slice_rdat_i),
      .rdat_valid_o (rdat_valid_o),
      .rdat_o       (rdat_o),
      .rdat_ready_i (rdat_ready_i)
  );

  // RSP
  rsp_t [NUM_SLICES-1:0] rsp_in;
  agent_id_t [NUM_SLICES-1:0] rsp_dest;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_rsp_in
    assign rsp_in[s]   = slice_rsp_i[s].rsp;
    assign rsp_dest[s] = slice_rsp_i[s].agent;
  end

  smn_router_out #(
      .T         (rsp_t),
      .NUM_DESTS (NUM_AGENTS),
      .NUM_SLICES(NUM_SLICES)
  ) u_rsp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pending_i    (slice_rsp_pending_i),
      .grant_o      (slice_rsp_grant_o),
      .slice_valid_i(slice_rsp_valid_i),
      .slice_data_i (rsp_in),
      .slice_dest_i (rsp_dest),
      .valid_o      (rsp_valid_o),
      .data_o       (rsp_o),
      .ready_i      (rsp_ready_i)
  );

  // SNP
  snp_t [NUM_SLICES-1:0] snp_in;
  agent_id_t [NUM_SLICES-1:0] snp_dest;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_snp_in
    assign snp_in[s]   = slice_snp_i[s].snp;
    assign snp_dest[s] = agent_id_t'(slice_snp_i[s].core);
  end

  smn_router_out #(
      .T         (snp_t),
      .NUM_DESTS (Cores),
      .NUM_SLICES(NUM_SLICES)
  ) u_snp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pending_i    (slice_snp_pending_i),
      .grant_o      (slice_snp_grant_o),
      .slice_valid_i(slice_snp_valid_i),
      .slice_data_i (snp_in),
      .slice_dest_i (snp_dest),
      .valid_o      (snp_valid_o),
      .data_o       (snp_o),
      .ready_i      (snp_ready_i)
  );

  // Dropped beats. Every port can drop a beat in the same cycle, so the
  // monitor gets the first one's fields and the count of the others, which
  // it can only count anyway. WDAT ranks before SRSP, then by agent.
  localparam int unsigned DropPorts = NUM_AGENTS + Cores;
  localparam int unsigned DropIndexW = $clog2(DropPorts);

  logic [DropPorts-1:0] drop;
  logic [DropPorts-1:0] drop_onehot;
  slice_id_t [DropPorts-1:0] drop_slice;
  logic [DropIndexW-1:0] drop_index;
  logic drop_any;
  logic [RouteDropW-1:0] drop_count;
  route_error_t route_error_d, route_error_q;

  assign drop = {srsp_drop, wdat_drop};
  assign drop_slice = {srsp_drop_slice, wdat_drop_slice};

  smn_lowest_one #(
      .N(DropPorts)
  ) u_drop_pick (
      .in_i    (drop),
      .onehot_o(drop_onehot),
      .index_o (drop_index),
      .valid_o (drop_any)
  );

  always_comb begin
    drop_count = '0;
    for (int unsigned p = 0; p < DropPorts; p++) begin
      drop_count += RouteDropW'(drop[p]);
    end
  end

  always_comb begin
    route_error_d = '0;
    route_error_d.valid = drop_any;
    if (32'(drop_index) < NUM_AGENTS) begin
      route_error_d.agent = agent_id_t'(drop_index);
    end else begin
      route_error_d.agent = agent_id_t'(32'(drop_index) - NUM_AGENTS);
    end
    for (int unsigned p = 0; p < DropPorts; p++) begin
      route_error_d.slice |= drop_onehot[p] ? drop_slice[p] : '0;
    end
    route_error_d.others = drop_count - RouteDropW'(drop_any);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_error_q <= '0;
    end else begin
      route_error_q <= route_error_d;
    end
  end

  assign route_error_o = route_error_q;

  // Checks
  `SMN_ASSERT_INIT(
      SlicesFitMessages,
      NUM_SLICES >= 1 && NUM_SLICES <= MaxSlices && (NUM_SLICES & (NUM_SLICES - 1)) == 0)
  `SMN_ASSERT_INIT(AgentsFitMessages, NUM_AGENTS >= 3 && NUM_AGENTS <= NumAgents)
  `SMN_ASSERT_KNOWN(InitDoneKnown, init_done_i)
  `SMN_ASSERT_INIT(DropsFitCount, DropPorts < 2 ** RouteDropW)
  `SMN_ASSERT(DropsReported, $past(drop_count)
              == route_error_o.others + RouteDropW'(route_error_o.valid))
  `SMN_ASSERT(ReportedSliceMissing, route_error_o.valid |-> 32'(route_error_o.slice) >= NUM_SLICES)
  `SMN_ASSERT(NoTrafficBeforeInit,
              !init_done_q |-> (req_valid_i == '0) && (wdat_valid_i == '0) && (srsp_valid_i == '0))
  `SMN_ASSERT(InitDoneStays, init_done_q |=> init_done_q)

endmodule
