// Credit and request order checker for smn_router, used by the proof and bound into simulation

// Credits are counted per port and channel from the pulses and the transfers, so an agent never
// holds more than the channel's depth and gets every credit back once its messages have reached
// the slices. For order we follow two requests of one agent to one line, picked at random, and
// the later one must not reach its slice while the earlier one is still in the router.
module smn_router_check
  import smn_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned NUM_AGENTS = NumAgents
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 init_done_i,
    input logic        [        NUM_AGENTS-1:0] req_valid_i,
    input req_t        [        NUM_AGENTS-1:0] req_i,
    input logic        [        NUM_AGENTS-1:0] req_credit_o,
    input logic        [        NUM_AGENTS-1:0] wdat_valid_i,
    input logic        [        NUM_AGENTS-1:0] wdat_credit_o,
    input logic        [        NUM_AGENTS-2:0] srsp_valid_i,
    input logic        [        NUM_AGENTS-2:0] srsp_credit_o,
    input logic        [        NUM_SLICES-1:0] slice_req_valid_o,
    input slice_req_t  [        NUM_SLICES-1:0] slice_req_o,
    input logic        [        NUM_SLICES-1:0] slice_req_ready_i,
    input logic        [        NUM_SLICES-1:0] slice_wdat_valid_o,
    input slice_wdat_t [        NUM_SLICES-1:0] slice_wdat_o,
    input logic        [        NUM_SLICES-1:0] slice_wdat_ready_i,
    input logic        [        NUM_SLICES-1:0] slice_srsp_valid_o,
    input slice_srsp_t [        NUM_SLICES-1:0] slice_srsp_o,
    input logic        [        NUM_SLICES-1:0] slice_srsp_ready_i,
    input logic                                 pick_first_i,
    input logic                                 pick_second_i,
    input logic        [$clog2(NUM_AGENTS)-1:0] pick_agent_i
);

  // Messages handed to the slices
  logic [NUM_SLICES-1:0] req_out, wdat_out, srsp_out;
  logic [NUM_SLICES-1:0][AgentW-1:0] req_port, wdat_port;
  logic [NUM_SLICES-1:0][CoreW-1:0] srsp_port;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      req_out[s]   = slice_req_valid_o[s] && slice_req_ready_i[s];
      wdat_out[s]  = slice_wdat_valid_o[s] && slice_wdat_ready_i[s];
      srsp_out[s]  = slice_srsp_valid_o[s] && slice_srsp_ready_i[s];
      req_port[s]  = slice_req_o[s].agent;
      wdat_port[s] = slice_wdat_o[s].agent;
      srsp_port[s] = slice_srsp_o[s].core;
    end
  end

  // Credits of every port. The credit task covers the returns of the channels it drives.
`ifdef COVER_CREDITS
  localparam bit CoverCredits = 1'b1;
`else
  localparam bit CoverCredits = 1'b0;
`endif

  smn_router_credit_check #(
      .PORTS (NUM_AGENTS),
      .SLICES(NUM_SLICES),
      .DEPTH (ReqCredits),
      .PortW (AgentW)
  ) u_req_credits (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_i),
      .valid_i         (req_valid_i),
      .credit_i        (req_credit_o),
      .delivered_i     (req_out),
      .delivered_port_i(req_port)
  );

  smn_router_credit_check #(
      .PORTS (NUM_AGENTS),
      .SLICES(NUM_SLICES),
      .DEPTH (WdatCredits),
      .PortW (AgentW),
      .COVER (CoverCredits)
  ) u_wdat_credits (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_i),
      .valid_i         (wdat_valid_i),
      .credit_i        (wdat_credit_o),
      .delivered_i     (wdat_out),
      .delivered_port_i(wdat_port)
  );

  smn_router_credit_check #(
      .PORTS (NUM_AGENTS - 1),
      .SLICES(NUM_SLICES),
      .DEPTH (SrspCredits),
      .PortW (CoreW),
      .COVER (CoverCredits)
  ) u_srsp_credits (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_i),
      .valid_i         (srsp_valid_i),
      .credit_i        (srsp_credit_o),
      .delivered_i     (srsp_out),
      .delivered_port_i(srsp_port)
  );

  // Environment rules the proof harness assumes: initialization ends once, and an agent does
  // not reuse a transaction ID while a request that carries it is still in the router
`ifndef FORMAL
  logic init_seen_q;
  logic [NUM_AGENTS-1:0][(1 << TxnIdW)-1:0] txn_inside_q;
  logic [NUM_AGENTS-1:0] txn_reused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_seen_q  <= 1'b0;
      txn_inside_q <= '0;
    end else begin
      init_seen_q <= init_seen_q || init_done_i;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        if (slice_req_valid_o[s] && slice_req_ready_i[s]) begin
          txn_inside_q[slice_req_o[s].agent][slice_req_o[s].req.txn_id] <= 1'b0;
        end
      end
      for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
        if (req_valid_i[a]) begin
          txn_inside_q[a][req_i[a].txn_id] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
      txn_reused[a] = req_valid_i[a] && txn_inside_q[a][req_i[a].txn_id];
    end
  end

  InitDoneOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_seen_q || init_done_i);
  TxnNotInside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) txn_reused == '0);
`endif

  // Which requests to follow. The proof takes the picks from the harness, because the proof
  // front end drops the anyseq attribute and gives an undriven net a new value at every use.
  // Simulation draws its own and leaves the pick ports unused.
`ifdef FORMAL
  logic pick_first;
  logic pick_second;
  logic [$clog2(NUM_AGENTS)-1:0] pick_agent;

  assign pick_first  = pick_first_i;
  assign pick_second = pick_second_i;
  assign pick_agent  = pick_agent_i;
`else
  logic unused_picks;
  assign unused_picks = ^{pick_first_i, pick_second_i, pick_agent_i};

  logic pick_first;
  logic pick_second;
  logic [$clog2(NUM_AGENTS)-1:0] pick_agent;

  always_ff @(posedge clk_i) begin
    pick_first  <= ($urandom_range(7) == 0);
    pick_second <= ($urandom_range(1) == 0);
    pick_agent  <= $clog2(NUM_AGENTS)'($urandom_range(NUM_AGENTS - 1));
  end
`endif

  typedef struct packed {
    logic       valid;
    line_addr_t line;
    txn_id_t    txn_id;
  } followed_t;

  followed_t first_q, second_q;
  agent_id_t agent_q;
  logic      arrives;
  req_t      arrival;
  logic first_out, second_out;

  assign arrives = 32'(pick_agent) < NUM_AGENTS && req_valid_i[pick_agent];
  assign arrival = req_i[pick_agent];

  always_comb begin
    first_out  = 1'b0;
    second_out = 1'b0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (slice_req_valid_o[s] && slice_req_ready_i[s] && slice_req_o[s].agent == agent_q) begin
        if (first_q.valid && slice_req_o[s].req.addr[AddrW-1:LineOffsetW] == first_q.line &&
            slice_req_o[s].req.txn_id == first_q.txn_id) begin
          first_out = 1'b1;
        end
        if (second_q.valid && slice_req_o[s].req.addr[AddrW-1:LineOffsetW] == second_q.line &&
            slice_req_o[s].req.txn_id == second_q.txn_id) begin
          second_out = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= '0;
      second_q <= '0;
      agent_q  <= '0;
    end else if (first_out) begin
      first_q  <= '0;
      second_q <= '0;
    end else if (!first_q.valid) begin
      if (arrives && pick_first) begin
        first_q <= '{valid: 1'b1, line: arrival.addr[AddrW-1:LineOffsetW], txn_id: arrival.txn_id};
        agent_q <= agent_id_t'(pick_agent);
      end
    end else if (second_q.valid) begin
      if (second_out) begin
        second_q <= '0;
      end
    end else if (arrives && pick_second && agent_id_t'(pick_agent) == agent_q &&
                 arrival.addr[AddrW-1:LineOffsetW] == first_q.line) begin
      second_q <= '{valid: 1'b1, line: first_q.line, txn_id: arrival.txn_id};
    end
  end

  // A later request of the agent to the line never passes the earlier one
  RequestsInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(second_out && !first_out));

`ifdef COVER_ORDER
  // The proof must reach the earlier request leaving with the later one waiting behind it
  OrderedPair :
  cover property (@(posedge clk_i) disable iff (!rst_ni) first_out && second_q.valid);
`endif

endmodule

`ifndef FORMAL
bind smn_router smn_router_check #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_AGENTS(NUM_AGENTS)
) u_router_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .init_done_i       (init_done_i),
    .req_valid_i       (req_valid_i),
    .req_i             (req_i),
    .req_credit_o      (req_credit_o),
    .wdat_valid_i      (wdat_valid_i),
    .wdat_credit_o     (wdat_credit_o),
    .srsp_valid_i      (srsp_valid_i),
    .srsp_credit_o     (srsp_credit_o),
    .slice_req_valid_o (slice_req_valid_o),
    .slice_req_o       (slice_req_o),
    .slice_req_ready_i (slice_req_ready_i),
    .slice_wdat_valid_o(slice_wdat_valid_o),
    .slice_wdat_o      (slice_wdat_o),
    .slice_wdat_ready_i(slice_wdat_ready_i),
    .slice_srsp_valid_o(slice_srsp_valid_o),
    .slice_srsp_o      (slice_srsp_o),
    .slice_srsp_ready_i(slice_srsp_ready_i),
    .pick_first_i      (1'b0),
    .pick_second_i     (1'b0),
    .pick_agent_i      ('0)
);
`endif
