// Offer of tracker entries to the router, one pick per destination
//
// Every destination picks one of its candidate entries round robin from a
// pointer of its own, a cycle ahead, and registers the pick with its payload,
// so the router's late grant only selects among flops. The granted entry is
// kept out of the next pick through a register one cycle later, because the
// router never grants one destination of a slice in two cycles in a row. The
// granted destination's pick is cleared, so an entry is never offered twice.

`include "smn_assert.svh"

module smn_tracker_offer
  import smn_pkg::*;
#(
    parameter int unsigned ENTRIES = 48,
    parameter int unsigned DESTS = NumAgents,
    parameter type T = logic,
    localparam int unsigned IndexW = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries waiting, by destination
    input logic [  DESTS-1:0][ENTRIES-1:0] candidate_i,
    input logic [ENTRIES-1:0]              withdraw_i,
    input T     [ENTRIES-1:0]              payload_i,

    // Router side
    output logic   [DESTS-1:0] pending_o,
    input  grant_t             grant_i,

    // Entry taken by the grant, in the grant's cycle
    output logic               granted_valid_o,
    output logic [ENTRIES-1:0] granted_o,
    output logic [ IndexW-1:0] granted_index_o,
    output T                   granted_payload_o
);

  localparam int unsigned DestSlots = 1 << AgentW;
  localparam int unsigned PayloadW = $bits(T);

  // A destination waits at most ENTRIES - 1 grants to others of its entries
  function automatic logic [ENTRIES-1:0] pick_from(logic [ENTRIES-1:0] candidates,
                                                   logic [IndexW-1:0] start);
    logic [ENTRIES-1:0] upper;
    upper = candidates & ~((ENTRIES'(1'b1) << start) - ENTRIES'(1'b1));
    if (upper != '0) begin
      return upper & (~upper + ENTRIES'(1'b1));
    end
    return candidates & (~candidates + ENTRIES'(1'b1));
  endfunction

  typedef struct packed {
    logic [IndexW-1:0] index;
    T                  payload;
  } offer_t;

  logic      [DestSlots-1:0][ENTRIES-1:0] pick_q;
  logic      [DestSlots-1:0]              picked_q;
  offer_t    [DestSlots-1:0]              offer_q;
  logic      [    DESTS-1:0]              pending_q;
  logic      [    DESTS-1:0][ IndexW-1:0] pointer_q;
  logic      [  ENTRIES-1:0]              held_q;
  agent_id_t                              held_dest_q;

  logic                                   grant_ok;
  logic      [    DESTS-1:0]              grant_here;
  logic      [    DESTS-1:0][ENTRIES-1:0] remaining;
  offer_t                                 granted_offer;

  // Grant
  assign grant_ok = grant_i.valid && (32'(grant_i.agent) < DESTS);

  for (genvar d = 0; d < DESTS; d++) begin : g_dest
    assign grant_here[d] = grant_ok && (grant_i.agent == agent_id_t'(unsigned'(d)));
    assign remaining[d] = candidate_i[d] & ~withdraw_i
        & ((held_dest_q == agent_id_t'(unsigned'(d))) ? ~held_q : '1);
  end

  // The grant's valid comes from one flop per destination rather than from
  // the granted pick, because it enables every flop of the outgoing message
  assign granted_valid_o = grant_ok && picked_q[grant_i.agent];
  assign granted_o = grant_ok ? pick_q[grant_i.agent] : '0;
  assign granted_offer = offer_q[grant_i.agent];
  assign granted_index_o = granted_offer.index;
  assign granted_payload_o = granted_offer.payload;

  // Picks for the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q    <= '0;
      picked_q  <= '0;
      offer_q   <= '0;
      pending_q <= '0;
    end else begin
      for (int unsigned d = 0; d < DESTS; d++) begin
        logic [ENTRIES-1:0] next;
        logic [PayloadW-1:0] payload;
        offer_t offer;
        next = pick_from(remaining[d], pointer_q[d]);
        offer = '0;
        payload = '0;
        for (int unsigned e = 0; e < ENTRIES; e++) begin
          if (next[e]) begin
            offer.index |= IndexW'(e);
            payload |= payload_i[e];
          end
        end
        offer.payload = T'(payload);
        pick_q[d] <= grant_here[d] ? '0 : next;
        picked_q[d] <= !grant_here[d] && |remaining[d];
        offer_q[d] <= offer;

        // The pending bit leaves the granted entry out at once, so that the
        // router can grant the next entry two cycles after this one
        pending_q[d] <= grant_here[d] ? |(remaining[d] & ~pick_q[d]) : |remaining[d];
      end
    end
  end

  assign pending_o = pending_q;

  // Pointers and the entry just granted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q   <= '0;
      held_q      <= '0;
      held_dest_q <= '0;
    end else begin
      held_q <= granted_o;
      if (grant_ok) begin
        held_dest_q <= grant_i.agent;
      end
      // A destination's own offer is the granted one, so the grant only
      // enables the pointer and never steers its value
      for (int unsigned d = 0; d < DESTS; d++) begin
        if (grant_here[d] && picked_q[d]) begin
          pointer_q[d] <= (32'(offer_q[d].index) == ENTRIES - 1) ? '0 : offer_q[d].index + 1'b1;
        end
      end
    end
  end

  // Checks
  `SMN_ASSERT(GrantInRange, grant_i.valid |-> 32'(grant_i.agent) < DESTS)
  `SMN_ASSERT(GrantEveryOtherCycle, grant_i.valid && $past(grant_i.valid)
                                    |-> grant_i.agent != $past(grant_i.agent))
  `SMN_ASSERT(GrantOffered, grant_i.valid |-> |granted_o || $past(|withdraw_i))
  `SMN_ASSERT(OneGranted, $onehot0(granted_o))
  `SMN_ASSERT(GrantedValid, granted_valid_o == |granted_o)
  `SMN_ASSERT(GrantedIndex, |granted_o |-> granted_o[granted_index_o])
  `SMN_ASSERT_KNOWN(GrantValidKnown, grant_i.valid)

  for (genvar d = 0; d < DESTS; d++) begin : g_check
    logic [ENTRIES-1:0] held_here;

    assign held_here = (held_dest_q == agent_id_t'(unsigned'(d))) ? held_q : '0;

    `SMN_ASSERT(OneOffer, $onehot0(pick_q[d]))
    `SMN_ASSERT(OfferStaysCandidate, (pick_q[d] & ~candidate_i[d]) == '0)
    `SMN_ASSERT(GrantedNotOffered, (pick_q[d] & held_here) == '0)
    `SMN_ASSERT(PendingOffered, pending_q[d] |-> |pick_q[d] || $past(grant_here[d]))
  end

endmodule
