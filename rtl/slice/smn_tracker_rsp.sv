// RSP queue of the trackers of one slice
//
// Every tracker holds at most one RSP message, and each destination agent
// picks among the trackers that have one for it, round robin in two levels.
// Requests and messages are registered on the way in, and the offer picks
// from those through registered group heads into a held offer, so neither
// the trackers' logic nor the router's grant reaches a pick in one cycle.

`include "smn_assert.svh"

module smn_tracker_rsp
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned TRACKERS = 48
) (
    input logic clk_i,
    input logic rst_ni,

    // One message per tracker, held until issued
    input  logic       [TRACKERS-1:0] request_i,
    input  slice_rsp_t [TRACKERS-1:0] message_i,
    output logic       [TRACKERS-1:0] issued_o,

    // Toward the router
    output agent_vec_t rsp_pending_o,
    input  grant_t     rsp_grant_i,
    output logic       rsp_valid_o,
    output slice_rsp_t rsp_o
);

  localparam int unsigned TrackerBits = (TRACKERS > 1) ? unsigned'($clog2(TRACKERS)) : 1;

  logic       [ TRACKERS-1:0]               request_q;
  slice_rsp_t [ TRACKERS-1:0]               message_q;
  logic       [NumAgents-1:0][TRACKERS-1:0] waiting;
  logic                                     rsp_picked;
  logic       [ TRACKERS-1:0]               rsp_pick;
  logic       [NumAgents-1:0]               offer_valid;
  logic       [NumAgents-1:0][TRACKERS-1:0] offer;
  slice_rsp_t [NumAgents-1:0]               offer_message;
  logic       [ TRACKERS-1:0]               offered;
  slice_rsp_t                               rsp_message;
  logic                                     rsp_valid_q;
  slice_rsp_t                               rsp_q;

  // Input register. The 48 trackers sit across the slice from the offer, so
  // each request and message takes a cycle to reach it. A request granted
  // in this cycle is dropped here, because its tracker clears it only in
  // the next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
    end else begin
      request_q <= request_i & ~issued_o;
    end
  end

  always_ff @(posedge clk_i) begin
    message_q <= message_i;
  end

  // Waiting messages by destination
  always_comb begin
    for (int unsigned a = 0; a < NumAgents; a++) begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        waiting[a][t] = request_q[t] && (message_q[t].agent == agent_id_t'(a));
      end
    end
  end

  // An RSP names no tracker, so the indices go unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TrackerBits-1:0] rsp_index;
  logic [NumAgents-1:0][TrackerBits-1:0] offer_index;
  /* verilator lint_on UNUSEDSIGNAL */

  smn_tracker_offer #(
      .ENTRIES(TRACKERS),
      .DESTS  (NumAgents),
      .T      (slice_rsp_t)
  ) u_offer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .candidate_i      (waiting),
      .withdraw_i       ('0),
      .payload_i        (message_q),
      .pending_o        (rsp_pending_o),
      .grant_i          (rsp_grant_i),
      .offer_valid_o    (offer_valid),
      .offer_o          (offer),
      .offer_index_o    (offer_index),
      .offer_payload_o  (offer_message),
      .granted_valid_o  (rsp_picked),
      .granted_o        (rsp_pick),
      .granted_index_o  (rsp_index),
      .granted_payload_o(rsp_message)
  );

  // Granted tracker. The trackers lie far from the port, so each one takes
  // the grant through a compare with its own message's agent rather than
  // through the offer's select. An offered message is a candidate of its
  // agent alone, so this picks the same tracker.
  always_comb begin
    offered = '0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      offered |= offer[a];
    end
  end

  for (genvar t = 0; t < TRACKERS; t++) begin : g_issued
    assign issued_o[t] = rsp_grant_i.valid && offered[t]
        && (rsp_grant_i.agent == message_q[t].agent);
  end

  // Message out. Each agent's next message is ready before the grant comes:
  // its offer, or the message held when it has none. The grant then picks
  // one of them, and with no grant the message stays.
  logic       [NumAgents-1:0] grant_agent;
  slice_rsp_t [NumAgents-1:0] rsp_next;
  slice_rsp_t                 rsp_d;

  for (genvar a = 0; a < NumAgents; a++) begin : g_next
    assign grant_agent[a] = rsp_grant_i.valid && (rsp_grant_i.agent == agent_id_t'(unsigned'(a)));
    assign rsp_next[a] = offer_valid[a] ? offer_message[a] : rsp_q;
  end

  always_comb begin
    rsp_d = (grant_agent == '0) ? rsp_q : '0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      rsp_d |= grant_agent[a] ? rsp_next[a] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_picked;
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_q <= rsp_d;
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  `SMN_ASSERT(IssuedWhenAsked, (issued_o & ~request_i) == '0)

  // A tracker holds its message unchanged until it is issued
  for (genvar t = 0; t < TRACKERS; t++) begin : g_check
    `SMN_ASSERT(MessageHeld, request_q[t] && request_i[t] |-> message_q[t] == message_i[t])
  end
  `SMN_ASSERT(IssuedIsGranted, issued_o == rsp_pick)
  `SMN_ASSERT(NextIsGranted, rsp_picked |-> rsp_d == rsp_message)
  `SMN_ASSERT(IssuedToItsAgent, |issued_o |-> rsp_message.agent == rsp_grant_i.agent)
  `SMN_ASSERT_VALID_KNOWN(RspOutKnown, rsp_valid_o, rsp_o)

endmodule
