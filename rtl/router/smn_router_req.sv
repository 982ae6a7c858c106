// REQ network: agent request buffers to the slices
//
// Each port offers up to two slices a cycle, one on each crossbar plane, and
// each slice takes at most one request per plane into a small input FIFO
// that it drains at one a cycle. Two planes give the allocator enough choice
// to carry 0.9 requests a cycle from every port under uniform traffic, which
// one plane with a single-pass allocator cannot. A request takes four cycles
// from the port to the slice: buffer write, port offer, slice grant and
// crossbar traversal into the slice FIFO.

`include "smn_assert.svh"

module smn_router_req
  import smn_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    localparam int unsigned Planes = 2,
    localparam int unsigned SliceFifoDepth = 4,
    localparam int unsigned SliceBits = $clog2(NUM_SLICES),
    localparam int unsigned AvailW = $clog2(SliceFifoDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Agents
    input  logic [NumAgents-1:0] req_valid_i,
    input  req_t [NumAgents-1:0] req_i,
    output logic [NumAgents-1:0] req_credit_o,

    // Slices
    output logic       [NUM_SLICES-1:0] slice_valid_o,
    output slice_req_t [NUM_SLICES-1:0] slice_req_o,
    input  logic       [NUM_SLICES-1:0] slice_ready_i
);

  // Ports
  logic [NumAgents-1:0][Planes-1:0] offer_live;
  logic [NumAgents-1:0][Planes-1:0][NUM_SLICES-1:0] offer_slice;
  logic [NumAgents-1:0][Planes-1:0] port_grant;
  req_t [NumAgents-1:0][Planes-1:0] port_transfer;
  logic [NUM_SLICES-1:0] slice_open;

  for (genvar a = 0; a < NumAgents; a++) begin : g_port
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
        .offer_live_o (offer_live[a]),
        .offer_slice_o(offer_slice[a]),
        .grant_i      (port_grant[a]),
        .transfer_o   (port_transfer[a])
    );
  end

  // Slice grants, one per plane, limited by room in the slice FIFO
  logic [NUM_SLICES-1:0][Planes-1:0][NumAgents-1:0] plane_request;
  logic [NUM_SLICES-1:0][Planes-1:0][NumAgents-1:0] plane_winner;
  logic [NUM_SLICES-1:0][Planes-1:0][$clog2(NumAgents)-1:0] plane_winner_index;
  logic [NUM_SLICES-1:0][Planes-1:0] plane_any;
  logic [NUM_SLICES-1:0][Planes-1:0] plane_grant;
  logic [NUM_SLICES-1:0][AvailW-1:0] avail_q, avail_d;
  logic [NUM_SLICES-1:0] slice_pop;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_alloc
    for (genvar p = 0; p < Planes; p++) begin : g_plane
      for (genvar a = 0; a < NumAgents; a++) begin : g_request
        assign plane_request[s][p][a] = offer_live[a][p] && offer_slice[a][p][s];
      end

      smn_rr_arb #(
          .N(NumAgents)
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
    assign plane_grant[s][0] = plane_any[s][0] && (avail_q[s] != '0);
    assign plane_grant[s][1] = plane_any[s][1]
        && ((avail_q[s] >= AvailW'(2)) || ((avail_q[s] == AvailW'(1)) && !plane_any[s][0]));

    assign slice_open[s] = (avail_q[s] != '0);
    assign avail_d[s] = avail_q[s] - AvailW'(plane_grant[s][0]) - AvailW'(plane_grant[s][1])
        + AvailW'(slice_pop[s]);
  end

  always_comb begin
    port_grant = '0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      for (int unsigned p = 0; p < Planes; p++) begin
        for (int unsigned s = 0; s < NUM_SLICES; s++) begin
          port_grant[a][p] |= plane_grant[s][p] && plane_winner[s][p][a];
        end
      end
    end
  end

  // Crossbar selects for the next cycle
  logic [NUM_SLICES-1:0][Planes-1:0] lane_valid_q;
  logic [NUM_SLICES-1:0][Planes-1:0][NumAgents-1:0] lane_select_q;
  agent_id_t [NUM_SLICES-1:0][Planes-1:0] lane_agent_q;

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
            lane_agent_q[s][p]  <= agent_id_t'(plane_winner_index[s][p]);
          end
        end
      end
    end
  end

  // Traversal into the slice FIFOs
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_out
    slice_req_t [Planes-1:0] lane_data;
    logic [$clog2(SliceFifoDepth+1)-1:0] fifo_count;
    logic fifo_empty;

    always_comb begin
      for (int unsigned p = 0; p < Planes; p++) begin
        lane_data[p].req = '0;
        for (int unsigned a = 0; a < NumAgents; a++) begin
          lane_data[p].req |= lane_select_q[s][p][a] ? port_transfer[a][p] : '0;
        end
        lane_data[p].agent = lane_agent_q[s][p];
      end
    end

    smn_router_fifo2 #(
        .T    (slice_req_t),
        .DEPTH(SliceFifoDepth)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (lane_valid_q[s]),
        .data_i (lane_data),
        .pop_i  (slice_pop[s]),
        .data_o (slice_req_o[s]),
        .empty_o(fifo_empty),
        .count_o(fifo_count)
    );

    assign slice_valid_o[s] = !fifo_empty;
    assign slice_pop[s] = slice_valid_o[s] && slice_ready_i[s];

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

endmodule
