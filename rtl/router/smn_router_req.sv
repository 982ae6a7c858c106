// REQ network: agent request buffers to the slices
//
// Each port offers up to two slices a cycle, one on each crossbar plane, and
// each slice takes at most one request per plane into a small input FIFO
// that it drains at one a cycle. Two planes give the allocator enough choice
// to carry 0.9 requests a cycle from every port under uniform traffic, which
// one plane with a single-pass allocator cannot. A request takes four cycles
// from the port to the slice: buffer write, port offer, slice grant and
// crossbar traversal into the slice FIFO. A slice grants a port only while
// that port's requests in flight toward it are fewer than the slice's
// allowance for the agent, so an agent at its tracker limit keeps its
// requests in its own port buffer and never fills the shared FIFOs.

`include "smn_assert.svh"

module smn_router_req
  import smn_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned NUM_AGENTS = NumAgents,
    localparam int unsigned AgentBits = $clog2(NUM_AGENTS),
    localparam int unsigned Planes = 2,
    localparam int unsigned SliceFifoDepth = 8,
    localparam int unsigned SliceBits = $clog2(NUM_SLICES),
    localparam int unsigned AvailW = $clog2(SliceFifoDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Agents
    input  logic [NUM_AGENTS-1:0] req_valid_i,
    input  req_t [NUM_AGENTS-1:0] req_i,
    output logic [NUM_AGENTS-1:0] req_credit_o,

    // Slices
    output logic       [NUM_SLICES-1:0]                                 slice_valid_o,
    output slice_req_t [NUM_SLICES-1:0]                                 slice_req_o,
    input  logic       [NUM_SLICES-1:0]                                 slice_ready_i,
    input  logic       [NUM_SLICES-1:0][NUM_AGENTS-1:0][AllowanceW-1:0] slice_allowance_i
);

  function automatic int unsigned flight_total(logic [NUM_AGENTS-1:0][AllowanceW-1:0] counts);
    int unsigned total;
    total = 0;
    for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
      total += 32'(counts[a]);
    end
    return total;
  endfunction

  // Ports
  logic [NUM_AGENTS-1:0][Planes-1:0] offer_live;
  logic [NUM_AGENTS-1:0][Planes-1:0][NUM_SLICES-1:0] offer_slice;
  logic [NUM_AGENTS-1:0][Planes-1:0][NUM_SLICES-1:0] port_grant;
  req_t [NUM_AGENTS-1:0][Planes-1:0] port_transfer;
  logic [NUM_SLICES-1:0] slice_open, grant_open;
  logic [NUM_SLICES-1:0][NUM_AGENTS-1:0] room_one_q;
  logic [NUM_SLICES-1:0][NUM_AGENTS-1:0] room_two_q;

  for (genvar a = 0; a < NUM_AGENTS; a++) begin : g_port
    logic [NUM_SLICES-1:0] port_room_one, port_room_two;

    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_room
      assign port_room_one[s] = room_one_q[s][a];
      assign port_room_two[s] = room_two_q[s][a];
    end

    smn_router_req_port #(
        .NUM_SLICES(NUM_SLICES)
    ) u_port (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .init_done_i  (init_done_i),
        .valid_i      (req_valid_i[a]),
        .req_i        (req_i[a]),
        .credit_o     (req_credit_o[a]),
        .slice_open_i (slice_open),
        .room_one_i   (port_room_one),
        .room_two_i   (port_room_two),
        .offer_live_o (offer_live[a]),
        .offer_slice_o(offer_slice[a]),
        .grant_slice_i(port_grant[a]),
        .transfer_o   (port_transfer[a])
    );
  end

  // Slice grants, one per plane, limited by room in the slice FIFO
  logic [NUM_SLICES-1:0][Planes-1:0][NUM_AGENTS-1:0] plane_request;
  logic [NUM_SLICES-1:0][Planes-1:0][NUM_AGENTS-1:0] plane_winner;
  logic [NUM_SLICES-1:0][Planes-1:0][AgentBits-1:0] plane_winner_index;
  logic [NUM_SLICES-1:0][Planes-1:0] plane_any;
  logic [NUM_SLICES-1:0][Planes-1:0] plane_grant;
  logic [NUM_SLICES-1:0][AvailW-1:0] avail_q, avail_d, avail_granted;
  logic [NUM_SLICES-1:0] open_d;
  logic [NUM_SLICES-1:0] slice_pop;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_alloc
    for (genvar p = 0; p < Planes; p++) begin : g_plane
      // Plane 0 asks for a free place in the request itself, so its winner
      // is already a grant and the port's credit count does not wait for it
      for (genvar a = 0; a < NUM_AGENTS; a++) begin : g_request
        assign plane_request[s][p][a] = offer_live[a][p] && offer_slice[a][p][s]
            && room_one_q[s][a] && ((p != 0) || grant_open[s]);
      end

      smn_rr_arb #(
          .N(NUM_AGENTS)
      ) u_arb (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .req_i        (plane_request[s][p]),
          .advance_i    (plane_grant[s][p]),
          .grant_o      (plane_winner[s][p]),
          .grant_index_o(plane_winner_index[s][p]),
          .valid_o      (plane_any[s][p])
      );
    end

    // Plane 0 takes the last free place when both planes have a request
    assign plane_grant[s][0] = plane_any[s][0];
    assign plane_grant[s][1] = plane_any[s][1]
        && ((avail_q[s] >= AvailW'(2)) || ((avail_q[s] == AvailW'(1)) && !plane_any[s][0]));

    // The pop comes last, from the slice's ready, so it only selects. The
    // grants never take more than the room, so a pop always leaves the FIFO
    // open.
    assign avail_granted[s] = avail_q[s] - AvailW'(plane_grant[s][0]) - AvailW'(plane_grant[s][1]);
    assign avail_d[s] = slice_pop[s] ? avail_granted[s] + 1'b1 : avail_granted[s];
    assign open_d[s] = slice_pop[s] || (avail_granted[s] != '0);

    `SMN_ASSERT(SliceOpenTracks, slice_open[s] == (avail_q[s] != '0))
    `SMN_ASSERT(GrantOpenCopy, grant_open[s] == slice_open[s])
  end

  // The open bit is kept in flops of its own rather than decoded from
  // avail_q, because it starts the ports' offer logic, which needs the whole
  // cycle. The slices' plane 0 requests take a second copy, so the grant
  // path does not carry the fanout to every port. The keep attribute stops
  // synthesis from joining the two equal flops.
  logic [NUM_SLICES-1:0] slice_open_q;
  (* keep = "true" *)logic [NUM_SLICES-1:0] grant_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_open_q <= '1;
      grant_open_q <= '1;
    end else begin
      slice_open_q <= open_d;
      grant_open_q <= open_d;
    end
  end

  assign slice_open = slice_open_q;
  assign grant_open = grant_open_q;

  always_comb begin
    for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
      for (int unsigned p = 0; p < Planes; p++) begin
        for (int unsigned s = 0; s < NUM_SLICES; s++) begin
          port_grant[a][p][s] = plane_grant[s][p] && plane_winner[s][p][a];
        end
      end
    end
  end

  // Requests in flight per slice and agent, from the grant until the slice's
  // allowance has counted them. The slice registers a request at its edge
  // before it counts it, so the allowance in cycle t counts what the slice
  // took before t - 1. A request taken by the slice is therefore dropped from
  // our count two cycles after the pop, and the two never overlap or leave a
  // gap. Dropping it one cycle after the pop would over-admit by one.
  typedef logic [AllowanceW-1:0] allowance_t;

  allowance_t [NUM_SLICES-1:0][NUM_AGENTS-1:0] flight_q;
  allowance_t [NUM_SLICES-1:0][NUM_AGENTS-1:0] flight_d;
  logic [NUM_SLICES-1:0][NUM_AGENTS-1:0] granted;
  logic [NUM_SLICES-1:0][NUM_AGENTS-1:0] room_one_d;
  logic [NUM_SLICES-1:0][NUM_AGENTS-1:0] room_two_d;
  logic [NUM_SLICES-1:0] popped_q, popped_qq;
  logic [NUM_SLICES-1:0][AgentBits-1:0] popped_agent_q, popped_agent_qq;
  logic [NUM_SLICES-1:0][NUM_AGENTS-1:0] offered;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_flight
    for (genvar a = 0; a < NUM_AGENTS; a++) begin : g_agent
      logic leave;
      logic [AllowanceW:0] base, allowance;

      assign offered[s][a] = (offer_live[a][0] && offer_slice[a][0][s])
          || (offer_live[a][1] && offer_slice[a][1][s]);
      assign granted[s][a] = (plane_grant[s][0] && plane_winner[s][0][a])
          || (plane_grant[s][1] && plane_winner[s][1][a]);
      assign leave = popped_qq[s] && (popped_agent_qq[s] == AgentBits'(a));
      assign base = {1'b0, flight_q[s][a]} - (AllowanceW + 1)'(leave);
      assign allowance = {1'b0, slice_allowance_i[s][a]};

      // Both outcomes of the late grant are compared ahead of it
      assign flight_d[s][a] = allowance_t'(base) + allowance_t'(granted[s][a]);
      assign room_one_d[s][a] = granted[s][a] ? (base + 1'b1 < allowance) : (base < allowance);
      assign room_two_d[s][a] = granted[s][a] ? (base + (AllowanceW + 1)'(2) < allowance)
          : (base + 1'b1 < allowance);

      `SMN_ASSERT(FlightNoUnderflow, leave |-> flight_q[s][a] != '0)
      `SMN_ASSERT(GrantWithinAllowance,
                  granted[s][a] |-> flight_q[s][a] < $past(slice_allowance_i[s][a]))
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
      room_one_q <= '0;
      room_two_q <= '0;
      popped_q <= '0;
      popped_qq <= '0;
      popped_agent_q <= '0;
      popped_agent_qq <= '0;
    end else begin
      flight_q <= flight_d;
      room_one_q <= room_one_d;
      room_two_q <= room_two_d;
      popped_q <= slice_pop;
      popped_qq <= popped_q;
      popped_agent_qq <= popped_agent_q;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        if (slice_pop[s]) begin
          popped_agent_q[s] <= slice_req_o[s].agent[AgentBits-1:0];
        end
      end
    end
  end

  // Crossbar selects for the next cycle
  logic [NUM_SLICES-1:0][Planes-1:0] lane_valid_q;
  logic [NUM_SLICES-1:0][Planes-1:0][NUM_AGENTS-1:0] lane_select_q;
  logic [NUM_SLICES-1:0][Planes-1:0][AgentBits-1:0] lane_agent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
      lane_select_q <= '0;
      lane_agent_q <= '0;
      avail_q <= {NUM_SLICES{AvailW'(SliceFifoDepth)}};
    end else begin
      lane_valid_q <= plane_grant;
      avail_q <= avail_d;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        for (int unsigned p = 0; p < Planes; p++) begin
          if (plane_grant[s][p]) begin
            lane_select_q[s][p] <= plane_winner[s][p];
            lane_agent_q[s][p]  <= plane_winner_index[s][p];
          end
        end
      end
    end
  end

  // Traversal into the slice FIFOs. The head of each slice FIFO sits in its
  // own register so that the slice port is driven straight from flops; the
  // entries behind it wait in a FIFO one shorter.
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_out
    slice_req_t [Planes-1:0] lane_data;
    slice_req_t body_head, head_q, head_next, head_stalled;
    logic head_valid_q, head_next_valid, valid_stalled;
    (* keep = "true" *) logic valid_port_q;
    logic body_pop, pop_stalled, body_empty;
    logic [$clog2(SliceFifoDepth)-1:0] body_count;
    logic [AvailW-1:0] fifo_count;

    always_comb begin
      for (int unsigned p = 0; p < Planes; p++) begin
        lane_data[p].req = '0;
        for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
          lane_data[p].req |= lane_select_q[s][p][a] ? port_transfer[a][p] : '0;
        end
        lane_data[p].agent = agent_id_t'(lane_agent_q[s][p]);
      end
    end

    // Every lane is pushed into the body, and the head takes the oldest
    // entry of the body and the lanes. When the body is empty and the head
    // is free or leaving, the older lane goes through the body into the
    // head in the same cycle. The slice's ready comes late, so the head,
    // its valid and the body's pop are formed for a stalled head ahead of
    // it, and the ready only selects. It never reaches the wide writes into
    // the body.
    assign head_next = !body_empty ? body_head : lane_valid_q[s][0] ? lane_data[0] : lane_data[1];
    assign head_next_valid = !body_empty || (|lane_valid_q[s]);
    assign head_stalled = head_valid_q ? head_q : head_next;
    assign valid_stalled = head_valid_q || head_next_valid;
    assign pop_stalled = !head_valid_q && head_next_valid;
    assign body_pop = slice_ready_i[s] ? head_next_valid : pop_stalled;

    smn_router_fifo2 #(
        .T    (slice_req_t),
        .DEPTH(SliceFifoDepth - 1)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (lane_valid_q[s]),
        .data_i (lane_data),
        .pop_i  (body_pop),
        .data_o (body_head),
        .empty_o(body_empty),
        .count_o(body_count)
    );

    // The port has a copy of the valid of its own, away from the pop logic,
    // kept apart from head_valid_q like the open flops
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q <= 1'b0;
        valid_port_q <= 1'b0;
      end else begin
        head_valid_q <= slice_ready_i[s] ? head_next_valid : valid_stalled;
        valid_port_q <= slice_ready_i[s] ? head_next_valid : valid_stalled;
      end
    end

    // Data needs no reset, it is only read behind head_valid_q. The port
    // takes a copy of its own, loaded in every cycle from the held head or
    // the next one, because synthesis gated the clock of a head that held
    // itself and drove the port late. The held head keeps its enable, so
    // the ready drives one gate there rather than the whole register. The
    // keep attribute stops synthesis from joining the two.
    (* keep = "true" *) slice_req_t port_q;

    always_ff @(posedge clk_i) begin
      if (!head_valid_q || slice_ready_i[s]) begin
        head_q <= head_next;
      end
      port_q <= slice_ready_i[s] ? head_next : head_stalled;
    end

    assign fifo_count = AvailW'(body_count) + AvailW'(head_valid_q);
    assign slice_valid_o[s] = valid_port_q;
    assign slice_req_o[s] = port_q;
    assign slice_pop[s] = head_valid_q && slice_ready_i[s];

    `SMN_ASSERT(ValidPortCopy, valid_port_q == head_valid_q)
    `SMN_ASSERT(PortCopy, head_valid_q |-> port_q == head_q)

    // What is counted in flight toward the slice is what it holds and
    // what is on its way, plus the requests it took in the last two cycles
    `SMN_ASSERT(FlightAccounted, flight_total(flight_q[s]
                ) == 32'(fifo_count) + 32'(lane_valid_q[s][0]) + 32'(lane_valid_q[s][1]) +
                    32'(popped_q[s]) + 32'(popped_qq[s]))

    // Room plus what is queued plus what is on its way is the depth
    `SMN_ASSERT(RoomAccounted,
                (32'(avail_q[s]) + 32'(fifo_count) + 32'(lane_valid_q[s][0]) + 32'(lane_valid_q[s][1]))
                    == SliceFifoDepth)
    `SMN_ASSERT(SliceOutStable, slice_valid_o[s] && !slice_ready_i[s] |=> $stable(slice_req_o[s]))
    `SMN_ASSERT(SliceOutHeld, slice_valid_o[s] && !slice_ready_i[s] |=> slice_valid_o[s])
    `SMN_ASSERT_VALID_KNOWN(SliceOutKnown, slice_valid_o[s], slice_req_o[s])
    `SMN_ASSERT(SliceOutRouted,
                slice_valid_o[s] |-> slice_of(
                    slice_req_o[s].req.addr[AddrW-1:LineOffsetW], SliceBits
                ) == slice_id_t'(s))
  end

  `SMN_ASSERT(PortOneGrantPerPlane, $countones(port_grant) == ($countones(plane_grant)))
  `SMN_ASSERT_KNOWN(AllowanceKnown, slice_allowance_i)

  // The slices cap the allowance at 7, which limits one agent's requests in
  // flight toward one slice, while the FIFO and its lanes can hold more from
  // several agents. An agent streaming alone into an empty FIFO has four in
  // flight (lane, head and the two cycles after the pop) and offers its
  // slice again while one offer is out, which needs room for two. The cap
  // therefore holds back only an agent with four or more of its own
  // requests already waiting in the FIFO.
  localparam int unsigned StreamFlight = 4;

  `SMN_ASSERT_INIT(AllowanceCapAboveStream, StreamFlight + 1 < (1 << AllowanceW) - 1)
  `SMN_COVER(CoverOfferWithoutRoom, |(offered & ~room_one_q))

endmodule
