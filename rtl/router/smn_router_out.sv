// Outbound network for single-beat messages, used for RSP and SNP
//
// Allocation takes two stages. In the first, every destination with room in
// its output FIFO picks one slice, round robin among those pending for it.
// In the second, every slice accepts one of the destinations that picked it,
// checked against its pending bits of that cycle. The grant leaves from a
// register, the slice sends the message in the cycle after it sees the
// grant, and the message crosses into the destination's FIFO as it arrives.

`include "smn_assert.svh"

module smn_router_out
  import smn_pkg::*;
#(
    parameter type T = logic,
    parameter int unsigned NUM_DESTS = NumAgents,
    parameter int unsigned NUM_SLICES = 16,
    localparam int unsigned DestW = $clog2(NUM_DESTS),
    localparam int unsigned SliceIdxW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1,
    localparam int unsigned OutDepth = 4,
    localparam int unsigned RoomW = $clog2(OutDepth + 1),
    localparam int unsigned SlotW = $clog2(OutDepth)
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

  // Places of each destination FIFO that neither hold a message nor wait for
  // one on its way. A grant of the last cycle still counts as free here and
  // is taken off when room is checked, so the grants of this cycle, which
  // come late out of the second stage, never reach the count.
  logic [NUM_DESTS-1:0][RoomW-1:0] free_q;
  logic [NUM_DESTS-1:0] has_room;
  logic [NUM_DESTS-1:0] dest_pop;

  function automatic logic [SlotW-1:0] next_slot(logic [SlotW-1:0] slot);
    return (slot == SlotW'(OutDepth - 1)) ? '0 : slot + 1'b1;
  endfunction

  // The slice sees a grant one cycle late, so its pending bits still show
  // the message of the last grant for one more cycle. That slice and
  // destination are left out of both stages for that cycle.
  logic [NUM_SLICES-1:0][NUM_DESTS-1:0] granted_q;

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
      assign pick_request[d][s] = pending_i[s][d] && !granted_q[s][d] && has_room[d];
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
  logic [NUM_DESTS-1:0][NUM_SLICES-1:0] dest_source;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_accept
    // The pick may be a cycle old, so the slice's pending bit is checked again
    for (genvar d = 0; d < NUM_DESTS; d++) begin : g_request
      assign accept_request[s][d] = pick_valid_q[d] && pick_q[d][s] && pending_i[s][d]
          && !granted_q[s][d] && has_room[d];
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
  end

  // Registered grants. They hold the same bits as the accept arbiters'
  // masks, and synthesis would drive the ports from those busy flops, so
  // they are kept apart to leave each port a flop of its own.
  (* keep = "true" *) grant_t [NUM_SLICES-1:0] grant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q   <= '0;
      granted_q <= '0;
    end else begin
      granted_q <= accept;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        grant_q[s].valid <= accept_valid[s];
        if (accept_valid[s]) begin
          grant_q[s].agent <= agent_id_t'(accept_index[s]);
        end
      end
    end
  end

  assign grant_o = grant_q;

  always_comb begin
    for (int unsigned d = 0; d < NUM_DESTS; d++) begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        dest_source[d][s] = granted_q[s][d];
      end
    end
  end

  // Traversal two cycles after the decision. A message that does not come
  // (a snoop whose slot gave up in the meantime) returns its place.
  logic [NUM_DESTS-1:0] expect_q;
  logic [NUM_DESTS-1:0][NUM_SLICES-1:0] source_q;
  logic [NUM_DESTS-1:0] missing;

  // The late valid of a missing message only selects between two counts
  logic [NUM_DESTS-1:0][RoomW-1:0] free_kept;

  for (genvar d = 0; d < NUM_DESTS; d++) begin : g_room
    assign has_room[d]  = (|dest_source[d]) ? (free_q[d] >= RoomW'(2)) : (free_q[d] != '0);
    assign free_kept[d] = free_q[d] - RoomW'(|dest_source[d]) + RoomW'(dest_pop[d]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
      source_q <= '0;
      free_q   <= {NUM_DESTS{RoomW'(OutDepth)}};
    end else begin
      for (int unsigned d = 0; d < NUM_DESTS; d++) begin
        expect_q[d] <= |dest_source[d];
        free_q[d]   <= missing[d] ? free_kept[d] + 1'b1 : free_kept[d];
        if (|dest_source[d]) begin
          source_q[d] <= dest_source[d];
        end
      end
    end
  end

  for (genvar d = 0; d < NUM_DESTS; d++) begin : g_dest
    T arriving;
    logic arriving_valid, push;
    logic fifo_empty;
    logic [RoomW-1:0] fifo_count;

    always_comb begin
      arriving = '0;
      arriving_valid = 1'b0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        arriving |= source_q[d][s] ? slice_data_i[s] : '0;
        arriving_valid |= source_q[d][s] && slice_valid_i[s];
      end
    end

    assign push = expect_q[d] && arriving_valid;
    assign missing[d] = expect_q[d] && !arriving_valid;

    // Output FIFO. The message on the source's lane is written into the tail
    // slot whenever one is expected, and the late valid only moves the write
    // pointer and the count. Room is taken at the grant, so that slot is
    // free and holds nothing that is read when the message does not come.
    T [OutDepth-1:0] slot_q;
    logic [SlotW-1:0] read_ptr_q, write_ptr_q;
    logic [RoomW-1:0] count_q;

    always_ff @(posedge clk_i) begin
      if (expect_q[d]) begin
        slot_q[write_ptr_q] <= arriving;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_ptr_q  <= '0;
        write_ptr_q <= '0;
        count_q     <= '0;
      end else begin
        if (push) begin
          write_ptr_q <= next_slot(write_ptr_q);
        end
        if (dest_pop[d]) begin
          read_ptr_q <= next_slot(read_ptr_q);
        end
        count_q <= count_q + RoomW'(push) - RoomW'(dest_pop[d]);
      end
    end

    assign data_o[d]   = slot_q[read_ptr_q];
    assign fifo_count  = count_q;
    assign fifo_empty  = (count_q == '0);
    assign valid_o[d]  = !fifo_empty;
    assign dest_pop[d] = valid_o[d] && ready_i[d];

    `SMN_ASSERT(RoomAccounted, (32'(free_q[d]) + 32'(fifo_count) + 32'(expect_q[d])) == OutDepth)
    `SMN_ASSERT(TailSlotFree, expect_q[d] |-> 32'(fifo_count) < OutDepth)
`ifndef SYNTHESIS
    // Slots that hold a pushed message. A slot written without a push must
    // never reach the destination.
    logic [OutDepth-1:0] slot_pushed_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_pushed_q <= '0;
      end else begin
        if (dest_pop[d]) begin
          slot_pushed_q[read_ptr_q] <= 1'b0;
        end
        if (push) begin
          slot_pushed_q[write_ptr_q] <= 1'b1;
        end
      end
    end

    `SMN_ASSERT(ReadOnlyPushed, valid_o[d] |-> slot_pushed_q[read_ptr_q])
    `SMN_ASSERT(PushedMatchesCount, $countones(slot_pushed_q) == 32'(fifo_count))
`endif
    `SMN_ASSERT(OneSourceInFlight, $onehot0(dest_source[d]))
    `SMN_ASSERT(OutStable, valid_o[d] && !ready_i[d] |=> $stable(data_o[d]))
    `SMN_ASSERT(OutHeld, valid_o[d] && !ready_i[d] |=> valid_o[d])
  end

  // Slice side checks
  logic [NUM_SLICES-1:0] sending_q;
  agent_id_t [NUM_SLICES-1:0] sending_dest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q <= '0;
      sending_dest_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        sending_q[s] <= grant_q[s].valid;
        sending_dest_q[s] <= grant_q[s].agent;
      end
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_check
    `SMN_ASSERT(AcceptPending, accept_valid[s] |-> pending_i[s][accept_index[s]])
    `SMN_ASSERT(AcceptOneHot, $onehot0(accept[s]))
    `SMN_ASSERT(SendOnlyWhenGranted, slice_valid_i[s] |-> sending_q[s])
    `SMN_ASSERT(SendToGrantedDest, slice_valid_i[s] |-> slice_dest_i[s] == sending_dest_q[s])
    `SMN_ASSERT_VALID_KNOWN(SliceDataKnown, slice_valid_i[s], slice_data_i[s])
  end

endmodule
