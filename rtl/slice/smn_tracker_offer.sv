// Offer of tracker entries to the router, one offer per destination
//
// We pick in two registered levels so that neither level sees all entries at
// once. Each destination keeps a registered head per group of GROUP entries,
// picked round robin within the group, and loads its offer from the heads
// round robin among the groups. An offer stays until it is granted or
// withdrawn, and the router's grant only selects among the offer flops. The
// pending bit is a copy of the offer's valid, so a grant in the cycle of the
// pending bit or in the one after finds the offer still there. The grant
// arrives late, so it is decoded once to one bit per destination, and every
// register it reaches has its other inputs ready before it.

`include "smn_assert.svh"

module smn_tracker_offer
  import smn_pkg::*;
#(
    parameter int unsigned ENTRIES = 48,
    parameter int unsigned DESTS = NumAgents,
    parameter int unsigned GROUP = 8,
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

    // Offers by destination, for late selects by the grant
    output logic [DESTS-1:0]              offer_valid_o,
    output logic [DESTS-1:0][ENTRIES-1:0] offer_o,
    output logic [DESTS-1:0][ IndexW-1:0] offer_index_o,
    output T     [DESTS-1:0]              offer_payload_o,

    // Entry taken by the grant, in the grant's cycle
    output logic               granted_valid_o,
    output logic [ENTRIES-1:0] granted_o,
    output logic [ IndexW-1:0] granted_index_o,
    output T                   granted_payload_o
);

  localparam int unsigned Groups = (ENTRIES + GROUP - 1) / GROUP;
  localparam int unsigned Padded = Groups * GROUP;
  localparam int unsigned MemberW = (GROUP > 1) ? $clog2(GROUP) : 1;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned PickW = (GROUP > Groups) ? GROUP : Groups;
  localparam int unsigned PickIndexW = (PickW > 1) ? $clog2(PickW) : 1;
  localparam int unsigned PayloadW = $bits(T);

  // Round-robin pick from start, at the wider of the two levels; the
  // unused high bits stay zero
  function automatic logic [PickW-1:0] pick_from(logic [PickW-1:0] candidates,
                                                 logic [PickIndexW-1:0] start);
    logic [PickW-1:0] upper;
    upper = candidates & ~((PickW'(1'b1) << start) - PickW'(1'b1));
    if (upper != '0) begin
      return upper & (~upper + PickW'(1'b1));
    end
    return candidates & (~candidates + PickW'(1'b1));
  endfunction

  typedef struct packed {
    logic [IndexW-1:0] index;
    T                  payload;
  } offer_t;

  // Offer registers
  logic      [  DESTS-1:0][ENTRIES-1:0]              pick_q;
  logic      [  DESTS-1:0]                           picked_q;
  offer_t    [  DESTS-1:0]                           offer_q;
  logic      [ENTRIES-1:0]                           held_q;

  // The pending port leaves the slice late in its budget, so it gets flops
  // of its own that synthesis must not merge with the offer's valid
  (* keep = "true" *)
  logic      [  DESTS-1:0]                           pending_q;
  agent_id_t                                         held_dest_q;

  // Group heads and pointers
  logic      [  DESTS-1:0][ Groups-1:0][  GROUP-1:0] head_q;
  logic      [  DESTS-1:0][ Groups-1:0]              head_valid_q;
  logic      [  DESTS-1:0][ Groups-1:0][MemberW-1:0] member_q;
  logic      [  DESTS-1:0][ GroupW-1:0]              group_q;

  logic      [  DESTS-1:0]                           grant_here;
  logic      [  DESTS-1:0]                           keep_offer;
  logic      [  DESTS-1:0][ENTRIES-1:0]              remaining;
  logic      [  DESTS-1:0][ Padded-1:0]              available;
  logic      [  DESTS-1:0][ Padded-1:0]              live;
  logic      [  DESTS-1:0][ Groups-1:0]              chosen_group;
  logic      [  DESTS-1:0][ Padded-1:0]              chosen;
  logic      [  DESTS-1:0][ Padded-1:0]              fresh;
  logic      [  DESTS-1:0]                           keep;
  logic      [  DESTS-1:0]                           load;
  offer_t                                            granted_offer;

  // Grant, one bit per destination
  for (genvar d = 0; d < DESTS; d++) begin : g_dest
    assign grant_here[d] = grant_i.valid && (grant_i.agent == agent_id_t'(unsigned'(d)));
    assign remaining[d] = candidate_i[d] & ~withdraw_i
        & ((held_dest_q == agent_id_t'(unsigned'(d))) ? ~held_q : '1);
    assign live[d] = Padded'(remaining[d]);
    assign available[d] = Padded'(remaining[d] & ~pick_q[d]);

    // A head is a cycle old, so it is checked against the entries still
    // live, and the current offer is never loaded a second time
    assign chosen_group[d] = Groups'(pick_from(PickW'(head_valid_q[d]), PickIndexW'(group_q[d])));
    for (genvar g = 0; g < Groups; g++) begin : g_chosen
      assign chosen[d][g*GROUP+:GROUP] = chosen_group[d][g] ? head_q[d][g] : '0;
    end
    assign fresh[d] = chosen[d] & live[d] & ~Padded'(pick_q[d]);

    // An offer that stays unless granted
    assign keep_offer[d] = picked_q[d] && |(pick_q[d] & remaining[d]);
    assign keep[d] = keep_offer[d] && !grant_here[d];
    assign load[d] = !keep[d] && |fresh[d];

    assign offer_valid_o[d] = picked_q[d];
    assign offer_o[d] = pick_q[d];
    assign offer_index_o[d] = offer_q[d].index;
    assign offer_payload_o[d] = offer_q[d].payload;
  end

  // Granted offer
  always_comb begin
    granted_valid_o = 1'b0;
    granted_o = '0;
    granted_offer = '0;
    for (int unsigned d = 0; d < DESTS; d++) begin
      if (grant_here[d]) begin
        granted_valid_o |= picked_q[d];
        granted_o |= pick_q[d];
        granted_offer |= offer_q[d];
      end
    end
  end

  assign granted_index_o   = granted_offer.index;
  assign granted_payload_o = granted_offer.payload;

  // Heads for the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      head_valid_q <= '0;
    end else begin
      for (int unsigned d = 0; d < DESTS; d++) begin
        for (int unsigned g = 0; g < Groups; g++) begin
          head_q[d][g] <= GROUP'(pick_from(
              PickW'(available[d][g*GROUP+:GROUP]), PickIndexW'(member_q[d][g])
          ));
          head_valid_q[d][g] <= |available[d][g*GROUP+:GROUP];
        end
      end
    end
  end

  // Offers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q    <= '0;
      picked_q  <= '0;
      offer_q   <= '0;
      pending_q <= '0;
    end else begin
      for (int unsigned d = 0; d < DESTS; d++) begin
        logic [PayloadW-1:0] payload;
        offer_t offer;
        offer   = '0;
        payload = '0;
        for (int unsigned e = 0; e < ENTRIES; e++) begin
          if (chosen[d][e]) begin
            offer.index |= IndexW'(e);
            payload |= payload_i[e];
          end
        end
        offer.payload = T'(payload);
        if (!keep[d]) begin
          pick_q[d]    <= ENTRIES'(fresh[d]);
          picked_q[d]  <= |fresh[d];
          offer_q[d]   <= offer;
          pending_q[d] <= |fresh[d];
        end
      end
    end
  end

  assign pending_o = pending_q;

  // Pointers move past an offer when it is loaded
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q <= '0;
      group_q  <= '0;
    end else begin
      for (int unsigned d = 0; d < DESTS; d++) begin
        if (load[d]) begin
          for (int unsigned g = 0; g < Groups; g++) begin
            if (chosen_group[d][g]) begin
              group_q[d] <= (g == Groups - 1) ? '0 : GroupW'(g + 1);
              for (int unsigned m = 0; m < GROUP; m++) begin
                if (head_q[d][g][m]) begin
                  member_q[d][g] <= (m == GROUP - 1) ? '0 : MemberW'(m + 1);
                end
              end
            end
          end
        end
      end
    end
  end

  // The entry just granted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= '0;
      held_dest_q <= '0;
    end else begin
      held_q <= granted_o;
      if (|grant_here) begin
        held_dest_q <= grant_i.agent;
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
  `SMN_ASSERT(OneGrantHere, $onehot0(grant_here))

  // A held offer must still carry its entry's payload
  `SMN_ASSERT(GrantedPayload, |granted_o |-> granted_payload_o == payload_i[granted_index_o])
  `SMN_ASSERT_KNOWN(GrantValidKnown, grant_i.valid)

  for (genvar d = 0; d < DESTS; d++) begin : g_check
    logic [ENTRIES-1:0] held_here;

    assign held_here = (held_dest_q == agent_id_t'(unsigned'(d))) ? held_q : '0;

    `SMN_ASSERT(OneOffer, $onehot0(pick_q[d]))
    `SMN_ASSERT(OfferValid, picked_q[d] == |pick_q[d])
    `SMN_ASSERT(PendingIsValid, pending_q[d] == picked_q[d])
    `SMN_ASSERT(OfferStaysCandidate, (pick_q[d] & ~candidate_i[d]) == '0)
    `SMN_ASSERT(GrantedNotOffered, (pick_q[d] & held_here) == '0)
    `SMN_ASSERT(OneChoice, $onehot0(chosen[d]))

    for (genvar g = 0; g < Groups; g++) begin : g_group
      `SMN_ASSERT(OneHead, $onehot0(head_q[d][g]))
      `SMN_ASSERT(HeadValid, head_valid_q[d][g] == |head_q[d][g])
    end
  end

endmodule
