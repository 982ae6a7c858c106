// RSP queue of the trackers of one slice
//
// Every tracker holds at most one RSP message, and each destination agent
// picks among the trackers that have one for it, round robin from a pointer
// of its own. The picks are made a cycle ahead and registered, so the
// router's grant only selects among flops.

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
  localparam int unsigned AgentSlots = 1 << AgentW;

  // Each destination picks round robin among its trackers from a pointer of
  // its own, so a tracker waits at most TRACKERS - 1 grants to its agent
  function automatic logic [TRACKERS-1:0] pick_from(logic [TRACKERS-1:0] candidates,
                                                    logic [TrackerBits-1:0] start);
    logic [TRACKERS-1:0] upper;
    upper = candidates & ~((TRACKERS'(1'b1) << start) - TRACKERS'(1'b1));
    if (upper != '0) begin
      return upper & (~upper + TRACKERS'(1'b1));
    end
    return candidates & (~candidates + TRACKERS'(1'b1));
  endfunction

  // The pick of every destination is made a cycle ahead and registered, so
  // the router's late grant only selects a ready one-hot vector. A tracker
  // just issued is left out of the next pick, and a new message waits one
  // more cycle to be offered.
  typedef struct packed {
    logic [TrackerBits-1:0] index;
    slice_rsp_t             message;
  } rsp_offer_t;

  logic [AgentSlots-1:0][TRACKERS-1:0] rsp_pick_q;
  rsp_offer_t [AgentSlots-1:0] rsp_offer_q;
  rsp_offer_t rsp_offer;
  logic [NumAgents-1:0][TrackerBits-1:0] rsp_pointer_q;
  logic [TRACKERS-1:0] rsp_pick;
  logic [TrackerBits-1:0] rsp_pick_index;
  logic rsp_grant_ok;
  logic rsp_valid_q;
  slice_rsp_t rsp_q;

  logic [NumAgents-1:0] rsp_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_pick_q    <= '0;
      rsp_offer_q   <= '0;
      rsp_pending_q <= '0;
    end else begin
      for (int unsigned a = 0; a < NumAgents; a++) begin
        logic [TRACKERS-1:0] waiting;
        logic [TRACKERS-1:0] next;
        rsp_offer_t offer;
        for (int unsigned t = 0; t < TRACKERS; t++) begin
          waiting[t] = request_i[t] && !issued_o[t] && (message_i[t].agent == agent_id_t'(a));
        end
        next  = pick_from(waiting, rsp_pointer_q[a]);
        offer = '0;
        for (int unsigned t = 0; t < TRACKERS; t++) begin
          if (next[t]) begin
            offer.index |= TrackerBits'(t);
            offer.message = offer.message | message_i[t];
          end
        end
        rsp_pick_q[a]    <= next;
        rsp_offer_q[a]   <= offer;
        rsp_pending_q[a] <= |waiting;
      end
    end
  end

  // The pending bits leave straight from flops, because the router times
  // them against a short share of the cycle
  assign rsp_pending_o = rsp_pending_q;

  assign rsp_grant_ok = rsp_grant_i.valid && (32'(rsp_grant_i.agent) < NumAgents);
  assign rsp_pick = rsp_grant_ok ? rsp_pick_q[rsp_grant_i.agent] : '0;
  assign issued_o = rsp_pick;
  assign rsp_offer = rsp_offer_q[rsp_grant_i.agent];
  assign rsp_pick_index = rsp_offer.index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q   <= 1'b0;
      rsp_pointer_q <= '0;
    end else begin
      rsp_valid_q <= |rsp_pick;
      for (int unsigned a = 0; a < NumAgents; a++) begin
        if (|rsp_pick && rsp_grant_i.agent == agent_id_t'(a)) begin
          rsp_pointer_q[a] <= (32'(rsp_pick_index) == TRACKERS - 1) ? '0 : rsp_pick_index + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (|rsp_pick) begin
      rsp_q <= rsp_offer.message;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  `SMN_ASSERT(RspGrantPending, rsp_grant_i.valid |-> |rsp_pick)
  `SMN_ASSERT(IssuedWhenAsked, (issued_o & ~request_i) == '0)
  `SMN_ASSERT(OneIssued, $onehot0(issued_o))
  `SMN_ASSERT_KNOWN(GrantValidKnown, rsp_grant_i.valid)
  `SMN_ASSERT_VALID_KNOWN(RspOutKnown, rsp_valid_o, rsp_o)

endmodule
