// Outbound network for single-beat messages, used for RSP and SNP
//
// Allocation takes two stages. In the first, every destination with room in
// its output FIFO picks one slice, round robin among those pending for it.
// In the second, every slice accepts one of the destinations that picked it,
// checked against its pending bits of that cycle, and the grant goes out to
// the slice from this stage without a flop so that the slice can send the
// message in the next cycle. The message crosses into the destination's
// FIFO as it arrives.

`include "smn_assert.svh"

module smn_router_out
  import smn_pkg::*;
#(
    parameter type T = logic,
    parameter int unsigned NUM_DESTS = NumAgents,
    parameter int unsigned NUM_SLICES = 16,
    localparam int unsigned DestW = $clog2(NUM_DESTS),
    localparam int unsigned SliceIdxW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1,
    localparam int unsigned OutDepth = 3,
    localparam int unsigned RoomW = $clog2(OutDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Slices
    input  logic      [NUM_SLICES-1:0][NUM_DESTS-1:0] pending_i,
    output grant_t    [NUM_SLICES-1:0]                grant_o,
    input  logic      [NUM_SLICES-1:0]                slice_valid_i,
    input  T          [NUM_SLICES-1:0]                slice_data_i,
    input  agent_id_t [NUM_SLICES-1:0]                slice_dest_i,

    // Destinations
    output logic [NUM_DESTS-1:0] valid_o,
    output T     [NUM_DESTS-1:0] data_o,
    input  logic [NUM_DESTS-1:0] ready_i
);

  logic [NUM_DESTS-1:0][RoomW-1:0] room_q;
  logic [NUM_DESTS-1:0] dest_pop;

  // Stage 1: each destination picks a slice
  logic [NUM_DESTS-1:0][NUM_SLICES-1:0] pick_request, pick;
  // The pick is kept one-hot, so the arbiters' index outputs go unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_DESTS-1:0][SliceIdxW-1:0] pick_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_DESTS-1:0] pick_valid;
  logic [NUM_DESTS-1:0][NUM_SLICES-1:0] pick_q;
  logic [NUM_DESTS-1:0] pick_valid_q;

  for (genvar d = 0; d < NUM_DESTS; d++) begin : g_pick
    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_request
      assign pick_request[d][s] = pending_i[s][d] && (room_q[d] != '0);
    end

    smn_rr_arb #(
        .N(NUM_SLICES)
    ) u_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (pick_request[d]),
        .advance_i    (pick_valid[d]),
        .grant_o      (pick[d]),
        .grant_index_o(pick_index[d]),
        .valid_o      (pick_valid[d])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= '0;
      pick_valid_q <= '0;
    end else begin
      pick_q <= pick;
      pick_valid_q <= pick_valid;
    end
  end

  // Stage 2: each slice accepts one destination
  logic [NUM_SLICES-1:0][NUM_DESTS-1:0] accept_request, accept;
  logic [NUM_SLICES-1:0][DestW-1:0] accept_index;
  logic [NUM_SLICES-1:0] accept_valid;
  logic [NUM_DESTS-1:0] dest_granted;
  logic [NUM_DESTS-1:0][NUM_SLICES-1:0] dest_source;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_accept
    // The pick may be a cycle old, so the slice's pending bit is checked again
    for (genvar d = 0; d < NUM_DESTS; d++) begin : g_request
      assign accept_request[s][d] = pick_valid_q[d] && pick_q[d][s] && pending_i[s][d]
          && (room_q[d] != '0);
    end

    smn_rr_arb #(
        .N(NUM_DESTS)
    ) u_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (accept_request[s]),
        .advance_i    (accept_valid[s]),
        .grant_o      (accept[s]),
        .grant_index_o(accept_index[s]),
        .valid_o      (accept_valid[s])
    );

    assign grant_o[s].valid = accept_valid[s];
    assign grant_o[s].agent = agent_id_t'(accept_index[s]);
  end

  always_comb begin
    dest_granted = '0;
    dest_source  = '0;
    for (int unsigned d = 0; d < NUM_DESTS; d++) begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        dest_granted[d] |= accept[s][d];
        dest_source[d][s] = accept[s][d];
      end
    end
  end

  // Traversal in the cycle after the grant
  logic [NUM_DESTS-1:0] expect_q;
  logic [NUM_DESTS-1:0][NUM_SLICES-1:0] source_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
      source_q <= '0;
      room_q   <= {NUM_DESTS{RoomW'(OutDepth)}};
    end else begin
      expect_q <= dest_granted;
      for (int unsigned d = 0; d < NUM_DESTS; d++) begin
        room_q[d] <= room_q[d] - RoomW'(dest_granted[d]) + RoomW'(dest_pop[d]);
        if (dest_granted[d]) begin
          source_q[d] <= dest_source[d];
        end
      end
    end
  end

  for (genvar d = 0; d < NUM_DESTS; d++) begin : g_dest
    T arriving;
    logic arriving_valid;
    logic fifo_full, fifo_empty;
    logic [$clog2(OutDepth+1)-1:0] fifo_count;

    always_comb begin
      arriving = '0;
      arriving_valid = 1'b0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        arriving |= source_q[d][s] ? slice_data_i[s] : '0;
        arriving_valid |= source_q[d][s] && slice_valid_i[s];
      end
    end

    smn_fifo #(
        .T    (T),
        .DEPTH(OutDepth)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (expect_q[d]),
        .data_i (arriving),
        .full_o (fifo_full),
        .pop_i  (dest_pop[d]),
        .data_o (data_o[d]),
        .empty_o(fifo_empty),
        .count_o(fifo_count)
    );

    assign valid_o[d]  = !fifo_empty;
    assign dest_pop[d] = valid_o[d] && ready_i[d];

    `SMN_ASSERT(SliceSent, expect_q[d] |-> arriving_valid)
    `SMN_ASSERT(RoomAccounted, (32'(room_q[d]) + 32'(fifo_count) + 32'(expect_q[d])) == OutDepth)
    `SMN_ASSERT(NoPushWhenFull, expect_q[d] |-> !fifo_full || dest_pop[d])
    `SMN_ASSERT(OutStable, valid_o[d] && !ready_i[d] |=> $stable(data_o[d]))
    `SMN_ASSERT(OutHeld, valid_o[d] && !ready_i[d] |=> valid_o[d])
    `SMN_ASSERT(GrantOneSource, $onehot0(dest_source[d]))
  end

  // Slice side checks
  logic [NUM_SLICES-1:0] sending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q <= '0;
    end else begin
      sending_q <= accept_valid;
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_check
    agent_id_t granted_dest_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        granted_dest_q <= '0;
      end else if (accept_valid[s]) begin
        granted_dest_q <= grant_o[s].agent;
      end
    end

    `SMN_ASSERT(GrantPending, grant_o[s].valid |-> pending_i[s][accept_index[s]])
    `SMN_ASSERT(SendOnlyWhenGranted, slice_valid_i[s] |-> sending_q[s])
    `SMN_ASSERT(SendToGrantedDest, sending_q[s] |-> slice_dest_i[s] == granted_dest_q)
    `SMN_ASSERT_VALID_KNOWN(SliceDataKnown, slice_valid_i[s], slice_data_i[s])
  end

endmodule
