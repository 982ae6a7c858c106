// Credit and request order checker for smn_router, used by the proof and bound into simulation

// Credits are counted per port and channel from the pulses and the transfers, so an agent never
// holds more than the channel's depth and gets every credit back once its messages have reached
// the slices. For order we follow one request picked at random, note how many requests of its
// agent to its slice are ahead of it, and check that exactly those leave before it.
module smn_router_check
  import smn_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned NUM_AGENTS = NumAgents
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  init_done_i,
    input logic         [        NUM_AGENTS-1:0] req_valid_i,
    input req_t         [        NUM_AGENTS-1:0] req_i,
    input logic         [        NUM_AGENTS-1:0] req_credit_o,
    input logic         [        NUM_AGENTS-1:0] wdat_valid_i,
    input slice_id_t    [        NUM_AGENTS-1:0] wdat_slice_i,
    input logic         [        NUM_AGENTS-1:0] wdat_credit_o,
    input logic         [        NUM_AGENTS-1:0] wdat_drop_i,
    input logic         [        NUM_AGENTS-2:0] srsp_valid_i,
    input slice_id_t    [        NUM_AGENTS-2:0] srsp_slice_i,
    input logic         [        NUM_AGENTS-2:0] srsp_credit_o,
    input logic         [        NUM_AGENTS-2:0] srsp_drop_i,
    input route_error_t                          route_error_o,
    input logic         [        NUM_SLICES-1:0] slice_req_valid_o,
    input slice_req_t   [        NUM_SLICES-1:0] slice_req_o,
    input logic         [        NUM_SLICES-1:0] slice_req_ready_i,
    input logic         [        NUM_SLICES-1:0] slice_wdat_valid_o,
    input slice_wdat_t  [        NUM_SLICES-1:0] slice_wdat_o,
    input logic         [        NUM_SLICES-1:0] slice_wdat_ready_i,
    input logic         [        NUM_SLICES-1:0] slice_srsp_valid_o,
    input slice_srsp_t  [        NUM_SLICES-1:0] slice_srsp_o,
    input logic         [        NUM_SLICES-1:0] slice_srsp_ready_i,
    input logic                                  pick_i,
    input logic         [$clog2(NUM_AGENTS)-1:0] pick_agent_i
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
      .delivered_port_i(req_port),
      .dropped_i       ('0)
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
      .delivered_port_i(wdat_port),
      .dropped_i       (wdat_drop_i)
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
      .delivered_port_i(srsp_port),
      .dropped_i       (srsp_drop_i)
  );

  // Beats for missing slices. Each one that enters is reported exactly once
  // to the monitor: never more reports than such beats have entered, and
  // all of them by the cycle after the WDAT and SRSP ports are empty.
  localparam int unsigned BeatsW = $clog2(2 * NUM_AGENTS * (WdatCredits + 4)) + 1;

  logic [BeatsW-1:0] beats_in, beats_out, missing_in, reported;
  logic [BeatsW-1:0] beats_inside_q, missing_inside_q;

  always_comb begin
    beats_in   = '0;
    beats_out  = '0;
    missing_in = '0;
    for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
      beats_in += BeatsW'(wdat_valid_i[a]);
      beats_out += BeatsW'(wdat_drop_i[a]);
      missing_in += BeatsW'(wdat_valid_i[a] && 32'(wdat_slice_i[a]) >= NUM_SLICES);
    end
    for (int unsigned c = 0; c < NUM_AGENTS - 1; c++) begin
      beats_in += BeatsW'(srsp_valid_i[c]);
      beats_out += BeatsW'(srsp_drop_i[c]);
      missing_in += BeatsW'(srsp_valid_i[c] && 32'(srsp_slice_i[c]) >= NUM_SLICES);
    end
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      beats_out += BeatsW'(wdat_out[s]) + BeatsW'(srsp_out[s]);
    end
    reported = BeatsW'(route_error_o.valid) + BeatsW'(route_error_o.others);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_inside_q   <= '0;
      missing_inside_q <= '0;
    end else begin
      beats_inside_q   <= beats_inside_q + beats_in - beats_out;
      missing_inside_q <= missing_inside_q + missing_in - reported;
    end
  end

  DropsNotMadeUp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reported <= missing_inside_q);
  DropsAllReported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beats_inside_q != '0 || missing_inside_q == reported);
  FirstDropHasOthers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      route_error_o.valid || route_error_o.others == '0);

`ifdef COVER_DROPS
  // The drop task must reach drops of several ports reported in one cycle,
  // and a report that empties the router of beats for missing slices
  DropsTogether :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      route_error_o.valid && route_error_o.others != '0);
  LastDropReported :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      beats_inside_q == '0 && reported != '0);
`endif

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

  // Which request to follow. The proof takes the pick from the harness, because the proof
  // front end drops the anyseq attribute and gives an undriven net a new value at every use.
  // Simulation draws its own and leaves the pick ports unused.
`ifdef FORMAL
  logic pick;
  logic [$clog2(NUM_AGENTS)-1:0] pick_agent;

  assign pick       = pick_i;
  assign pick_agent = pick_agent_i;
`else
  logic unused_picks;
  assign unused_picks = ^{pick_i, pick_agent_i};

  logic pick;
  logic [$clog2(NUM_AGENTS)-1:0] pick_agent;

  always_ff @(posedge clk_i) begin
    pick       <= ($urandom_range(1) == 0);
    pick_agent <= $clog2(NUM_AGENTS)'($urandom_range(NUM_AGENTS - 1));
  end
`endif

  // Requests of every agent inside the router, by slice
  localparam int unsigned SliceBits = $clog2(NUM_SLICES);
  localparam int unsigned SliceIdxW = (NUM_SLICES > 1) ? SliceBits : 1;
  localparam int unsigned InsideW = $clog2(ReqCredits + NUM_SLICES + 1) + 1;

  logic [NUM_AGENTS-1:0][SliceIdxW-1:0] req_slice;
  logic [NUM_AGENTS-1:0][NUM_SLICES-1:0] req_in, req_left;
  logic [NUM_AGENTS-1:0][NUM_SLICES-1:0][InsideW-1:0] inside_q;

  always_comb begin
    req_in   = '0;
    req_left = '0;
    for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
      req_slice[a] = SliceIdxW'(slice_of(req_i[a].addr[AddrW-1:LineOffsetW], SliceBits));
      req_in[a][req_slice[a]] = req_valid_i[a];
    end
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (req_out[s] && 32'(req_port[s]) < NUM_AGENTS) begin
        req_left[req_port[s]][s] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= '0;
    end else begin
      for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
        for (int unsigned s = 0; s < NUM_SLICES; s++) begin
          inside_q[a][s] <= inside_q[a][s] + InsideW'(req_in[a][s]) - InsideW'(req_left[a][s]);
        end
      end
    end
  end

  // The followed request and the requests of its agent to its slice still ahead of it
  logic                 followed_q;
  agent_id_t            agent_q;
  logic [SliceIdxW-1:0] slice_q;
  txn_id_t              txn_id_q;
  logic [  InsideW-1:0] ahead_q;
  logic                 arrives;
  logic [SliceIdxW-1:0] arrival_slice;
  logic                 followed_out, other_out;

  assign arrives       = pick && 32'(pick_agent) < NUM_AGENTS && req_valid_i[pick_agent];
  assign arrival_slice = req_slice[pick_agent];

  always_comb begin
    followed_out = 1'b0;
    other_out    = 1'b0;
    if (followed_q && req_out[slice_q] && req_port[slice_q] == agent_q) begin
      followed_out = slice_req_o[slice_q].req.txn_id == txn_id_q;
      other_out    = !followed_out;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      followed_q <= 1'b0;
      agent_q    <= '0;
      slice_q    <= '0;
      txn_id_q   <= '0;
      ahead_q    <= '0;
    end else if (followed_q) begin
      if (followed_out) begin
        followed_q <= 1'b0;
      end else if (other_out) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end else if (arrives) begin
      followed_q <= 1'b1;
      agent_q    <= agent_id_t'(pick_agent);
      slice_q    <= arrival_slice;
      txn_id_q   <= req_i[pick_agent].txn_id;
      ahead_q    <= inside_q[pick_agent][arrival_slice] -
                    InsideW'(req_left[pick_agent][arrival_slice]);
    end
  end

  // Requests of one agent to one slice reach it in the order they were sent, so the followed
  // request leaves only after all those ahead of it, and no later one leaves before it
  RequestsInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(followed_out && ahead_q != '0) && !(other_out && ahead_q == '0));

`ifdef COVER_ORDER
  // The proof must reach an earlier request leaving with the followed one waiting behind it
  OrderedPair :
  cover property (@(posedge clk_i) disable iff (!rst_ni) other_out && ahead_q != '0);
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
    .wdat_slice_i      (wdat_slice),
    .wdat_credit_o     (wdat_credit_o),
    .wdat_drop_i       (wdat_drop),
    .srsp_valid_i      (srsp_valid_i),
    .srsp_slice_i      (srsp_slice),
    .srsp_credit_o     (srsp_credit_o),
    .srsp_drop_i       (srsp_drop),
    .route_error_o     (route_error_o),
    .slice_req_valid_o (slice_req_valid_o),
    .slice_req_o       (slice_req_o),
    .slice_req_ready_i (slice_req_ready_i),
    .slice_wdat_valid_o(slice_wdat_valid_o),
    .slice_wdat_o      (slice_wdat_o),
    .slice_wdat_ready_i(slice_wdat_ready_i),
    .slice_srsp_valid_o(slice_srsp_valid_o),
    .slice_srsp_o      (slice_srsp_o),
    .slice_srsp_ready_i(slice_srsp_ready_i),
    .pick_i            (1'b0),
    .pick_agent_i      ('0)
);
`endif
