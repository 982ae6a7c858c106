// Request buffer of one agent port
//
// Requests land in a free entry and join a linked list per slice, so the
// oldest request for every slice is known from the list heads without any
// search. Each cycle the port offers up to two slices whose lists are not
// empty and whose allowance for this agent has room, one on each plane of
// the crossbar. A slice that takes an offer gets the head of the list as it
// stands in that cycle, so requests from this port to one slice leave in
// order. The offered head is read into a register of its plane while the
// slices decide, and the crossbar takes the granted request from there.

`include "smn_assert.svh"

module smn_router_req_port
  import smn_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned DEPTH = ReqCredits,
    localparam int unsigned Planes = 2,
    localparam int unsigned SliceBits = $clog2(NUM_SLICES),
    localparam int unsigned SliceIdxW = (NUM_SLICES > 1) ? SliceBits : 1,
    localparam int unsigned EntryW = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Agent side
    input  logic valid_i,
    input  req_t req_i,
    output logic credit_o,

    // Offers, registered, one per plane
    input  logic [NUM_SLICES-1:0]                 slice_open_i,
    input  logic [NUM_SLICES-1:0]                 room_one_i,
    input  logic [NUM_SLICES-1:0]                 room_two_i,
    output logic [    Planes-1:0]                 offer_live_o,
    output logic [    Planes-1:0][NUM_SLICES-1:0] offer_slice_o,
    input  logic [    Planes-1:0][NUM_SLICES-1:0] grant_slice_i,

    // Entries taken in the previous cycle
    output req_t [Planes-1:0] transfer_o
);

  // Storage
  req_t [DEPTH-1:0] entry_q;
  logic [DEPTH-1:0] used_q, used_d;
  logic [DEPTH-1:0][EntryW-1:0] next_q;

  // Per-slice lists
  logic [NUM_SLICES-1:0][EntryW-1:0] head_q, head_d;
  logic [NUM_SLICES-1:0][EntryW-1:0] tail_q, tail_d;
  logic [NUM_SLICES-1:0] nonempty_q, nonempty_d;
  logic [NUM_SLICES-1:0] multiple_q, multiple_d;

  // Offers and transfers
  logic [Planes-1:0] offer_valid_q;
  logic [Planes-1:0][NUM_SLICES-1:0] offer_onehot_q;
  logic [Planes-1:0][EntryW-1:0] offer_head;
  logic [Planes-1:0] grant;
  req_t [Planes-1:0] transfer_q;

  // Arrival
  logic arrive;
  logic [DEPTH-1:0] free_onehot;
  logic [EntryW-1:0] free_entry;
  logic free_found;
  logic [SliceIdxW-1:0] arrive_slice;
  logic [NUM_SLICES-1:0] arrive_onehot;

  assign arrive = valid_i;

  smn_lowest_one #(
      .N(DEPTH)
  ) u_free_pick (
      .in_i    (~used_q),
      .onehot_o(free_onehot),
      .index_o (free_entry),
      .valid_o (free_found)
  );

  assign arrive_slice  = SliceIdxW'(slice_of(req_i.addr[AddrW-1:LineOffsetW], SliceBits));
  assign arrive_onehot = arrive ? (NUM_SLICES'(1) << arrive_slice) : '0;

  always_ff @(posedge clk_i) begin
    if (arrive) begin
      entry_q[free_entry] <= req_i;
    end
  end

  // Stage 1: offer up to two slices
  logic [NUM_SLICES-1:0] in_flight;
  logic [NUM_SLICES-1:0] eligible;
  logic [NUM_SLICES-1:0] pointer_mask_q, pointer_mask, pointer_mask_d;
  logic [Planes-1:0][NUM_SLICES-1:0] past_offer_q;
  logic [Planes-1:0] granted_q;
  logic [NUM_SLICES-1:0] upper, upper_rest, lower;
  logic [NUM_SLICES-1:0] first_pick, second_pick;
  logic [NUM_SLICES-1:0] past_picks;

  always_comb begin
    in_flight = '0;
    for (int unsigned p = 0; p < Planes; p++) begin
      in_flight |= offer_valid_q[p] ? offer_onehot_q[p] : '0;
    end
  end

  // A slice already offered may be offered again only when a second request
  // for it waits behind the first, and the allowance has room for both,
  // because the first may be taken this cycle. The room bits are a cycle
  // old here; the slice checks them again when it grants.
  assign eligible = nonempty_q & slice_open_i
      & ((~in_flight & room_one_i) | (in_flight & multiple_q & room_two_i));

  assign upper = eligible & pointer_mask;
  assign lower = eligible & ~pointer_mask;

  // Bit i is set when any bit below i is set. The picks and the next mask
  // use this prefix OR rather than an add, to keep the carry chain off the
  // offer path.
  function automatic logic [NUM_SLICES-1:0] any_below(logic [NUM_SLICES-1:0] bits);
    logic [NUM_SLICES-1:0] prefix;
    prefix = bits << 1;
    for (int unsigned shift = 1; shift < NUM_SLICES; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    return prefix;
  endfunction

  logic [NUM_SLICES-1:0] upper_below, lower_below, rest_below, lower_rest, lower_rest_below;

  assign upper_below = any_below(upper);
  assign lower_below = any_below(lower);
  assign upper_rest = upper & upper_below;
  assign lower_rest = lower & lower_below;
  assign lower_rest_below = any_below(lower_rest);
  assign rest_below = any_below(upper_rest);

  // Either plane has an offer when so many slices are eligible, which the
  // flags take from eligible itself rather than from the picks
  logic any_eligible, two_eligible;

  assign any_eligible = |eligible;
  assign two_eligible = |(eligible & any_below(eligible));

  always_comb begin
    if (|upper) begin
      first_pick  = upper & ~upper_below;
      second_pick = (|upper_rest) ? (upper_rest & ~rest_below) : (lower & ~lower_below);
    end else begin
      first_pick  = lower & ~lower_below;
      second_pick = lower_rest & ~lower_rest_below;
    end
  end

  // Past the last pick. The slices above the lowest bit of a set are the
  // bits above any of its bits, so this is one of the prefixes above and
  // waits for no pick.
  always_comb begin
    if (|upper_rest) begin
      past_picks = rest_below;
    end else if (|upper && |lower) begin
      past_picks = lower_below;
    end else if (|upper) begin
      past_picks = upper_below;
    end else if (|lower_rest) begin
      past_picks = lower_rest_below;
    end else begin
      past_picks = lower_below;
    end
  end

  // Priority mask, moved past the later granted offer, or past the picks in
  // a cycle with no offer live. The grants come late, so only a flag per
  // plane is registered and the mask is chosen from flops in the next cycle.
  always_comb begin
    if (granted_q[1]) begin
      pointer_mask = past_offer_q[1];
    end else if (granted_q[0]) begin
      pointer_mask = past_offer_q[0];
    end else begin
      pointer_mask = pointer_mask_q;
    end
  end

  assign pointer_mask_d = (!offer_valid_q[0] && any_eligible) ? past_picks : pointer_mask;

  // The slices' allocators read the offers from copies of their own, so
  // the list and mask logic behind the offer flops does not load the
  // output. The keep attribute stops synthesis from joining the equal flops.
  (* keep = "true" *) logic [Planes-1:0] offer_live_q;
  (* keep = "true" *) logic [Planes-1:0][NUM_SLICES-1:0] offer_slice_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q  <= '0;
      offer_onehot_q <= '0;
      offer_live_q   <= '0;
      offer_slice_q  <= '0;
      pointer_mask_q <= '1;
      past_offer_q   <= '0;
      granted_q      <= '0;
    end else begin
      offer_valid_q[0]  <= any_eligible;
      offer_valid_q[1]  <= two_eligible;
      offer_onehot_q[0] <= first_pick;
      offer_onehot_q[1] <= second_pick;
      offer_live_q[0]   <= any_eligible;
      offer_live_q[1]   <= two_eligible;
      offer_slice_q[0]  <= first_pick;
      offer_slice_q[1]  <= second_pick;
      pointer_mask_q    <= pointer_mask_d;
      for (int unsigned p = 0; p < Planes; p++) begin
        past_offer_q[p] <= any_below(offer_onehot_q[p]);
        granted_q[p]    <= grant[p];
      end
    end
  end

  // Stage 2: heads of the offered slices as they are now
  always_comb begin
    for (int unsigned p = 0; p < Planes; p++) begin
      offer_head[p] = '0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        offer_head[p] |= offer_onehot_q[p][s] ? head_q[s] : '0;
      end
    end
  end

  assign offer_live_o  = offer_live_q;
  assign offer_slice_o = offer_slice_q;

  // List and entry updates. Only the offered slice of a plane can grant it,
  // so the lists take the grants slice by slice and skip the reduction.
  logic [NUM_SLICES-1:0] remove;
  logic [Planes-1:0][DEPTH-1:0] taken_onehot;

  always_comb begin
    remove = '0;
    for (int unsigned p = 0; p < Planes; p++) begin
      grant[p] = |grant_slice_i[p];
      remove |= grant_slice_i[p];
      taken_onehot[p] = grant[p] ? (DEPTH'(1) << offer_head[p]) : '0;
    end
  end

  // Next list state both with and without a removal, so that the late grant
  // only picks between them
  logic [NUM_SLICES-1:0][EntryW-1:0] head_link;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_list
    logic single;
    logic kept_nonempty, removed_nonempty;
    logic [EntryW-1:0] kept_head, removed_head, next_tail;
    logic kept_multiple, removed_multiple;

    assign head_link[s] = next_q[head_q[s]];
    assign single = (head_q[s] == tail_q[s]);
    assign next_tail = arrive_onehot[s] ? free_entry : tail_q[s];

    assign kept_nonempty = nonempty_q[s] || arrive_onehot[s];
    assign kept_head = nonempty_q[s] ? head_q[s] : free_entry;
    assign kept_multiple = kept_nonempty && (kept_head != next_tail);

    assign removed_nonempty = !single || arrive_onehot[s];
    assign removed_head = single ? free_entry : head_link[s];
    assign removed_multiple = removed_nonempty && (removed_head != next_tail);

    assign nonempty_d[s] = remove[s] ? removed_nonempty : kept_nonempty;
    assign head_d[s] = remove[s] ? removed_head : kept_head;
    assign tail_d[s] = next_tail;
    assign multiple_d[s] = remove[s] ? removed_multiple : kept_multiple;
  end

  always_comb begin
    used_d = used_q;
    if (arrive) begin
      used_d |= free_onehot;
    end
    for (int unsigned p = 0; p < Planes; p++) begin
      used_d &= ~taken_onehot[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      nonempty_q <= '0;
      multiple_q <= '0;
    end else begin
      used_q <= used_d;
      head_q <= head_d;
      tail_q <= tail_d;
      nonempty_q <= nonempty_d;
      multiple_q <= multiple_d;
    end
  end

  // Links are only read behind a valid list, so they need no reset
  always_ff @(posedge clk_i) begin
    if (arrive && nonempty_q[arrive_slice]) begin
      next_q[tail_q[arrive_slice]] <= free_entry;
    end
  end

  // Traversal. Each plane loads the head entry of its offer every cycle,
  // granted or not, so the late grant never reaches these registers and the
  // crossbar reads the granted request from flops in the next cycle. They
  // take no enable, because the offer valid flop already drives the slice
  // allocators and is on the grant path. A granted entry is freed at the
  // grant and can be rewritten by an arrival from the next cycle on, when
  // its copy is already held here.
  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < Planes; p++) begin
      transfer_q[p] <= entry_q[offer_head[p]];
    end
  end

  assign transfer_o = transfer_q;

  // Credits. The grants come late out of the slices' allocators, so the
  // entries they free join the owed credits a cycle later, and until then
  // they still count as occupied for the credit checks.
  logic [1:0] free_count, free_count_q;
  logic [$clog2(DEPTH+1)-1:0] used_count, occupancy;

  assign free_count = 2'(grant[0]) + 2'(grant[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= '0;
    end else begin
      free_count_q <= free_count;
    end
  end

  always_comb begin
    used_count = '0;
    for (int unsigned e = 0; e < DEPTH; e++) begin
      used_count += ($clog2(DEPTH + 1))'(used_q[e]);
    end
  end

  assign occupancy = used_count + ($clog2(DEPTH + 1))'(free_count_q);

  smn_router_credit #(
      .DEPTH   (DEPTH),
      .MAX_FREE(Planes)
  ) u_credit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (init_done_i),
      .transfer_i  (valid_i),
      .free_count_i(free_count_q),
      .occupancy_i (occupancy),
      .credit_o    (credit_o)
  );

  // Checks
  `SMN_ASSERT_VALID_KNOWN(ReqKnown, valid_i, req_i)
  `SMN_ASSERT(ArrivalHasEntry, arrive |-> free_found)
  // An offer made with one request in the list is not made again until its
  // grant is known, so an offer always finds its list nonempty
  `SMN_ASSERT(OfferLive0, offer_valid_q[0] |-> |(offer_onehot_q[0] & nonempty_q))
  `SMN_ASSERT(OfferLive1, offer_valid_q[1] |-> |(offer_onehot_q[1] & nonempty_q))
  `SMN_ASSERT(GrantOnlyOffered0, (grant_slice_i[0] & ~offer_onehot_q[0]) == '0)
  `SMN_ASSERT(GrantOnlyOffered1, (grant_slice_i[1] & ~offer_onehot_q[1]) == '0)
  `SMN_ASSERT(PointerPastLastPick,
              !offer_valid_q[0] && any_eligible |-> pointer_mask_d == any_below(
              (|second_pick) ? second_pick : first_pick))
  `SMN_ASSERT(PointerPastGrant, grant[0] || grant[1] |=> pointer_mask == any_below(
                                $past(grant[1] ? offer_onehot_q[1] : offer_onehot_q[0])))
  `SMN_ASSERT(PointerHeldUngranted,
              offer_valid_q[0] && !grant[0] && !grant[1] |=> pointer_mask == $past(pointer_mask))
  `SMN_ASSERT(PointerIdle, !offer_valid_q[0] && !any_eligible |=> pointer_mask_q == $past
                           (pointer_mask))
  `SMN_ASSERT(FirstOfferFlag, any_eligible == (|first_pick))
  `SMN_ASSERT(SecondOfferFlag, two_eligible == (|second_pick))
  `SMN_ASSERT(OffersDistinct, (offer_onehot_q[0] & offer_onehot_q[1]) == '0)
  `SMN_ASSERT(OfferOneHot, $onehot0(offer_onehot_q[0]) && $onehot0(offer_onehot_q[1]))
  `SMN_ASSERT(OfferCopies, offer_live_q == offer_valid_q && offer_slice_q == offer_onehot_q)
  `SMN_ASSERT(TakenWasUsed, ((taken_onehot[0] | taken_onehot[1]) & ~used_q) == '0)
  `SMN_ASSERT(TakenDistinct, (taken_onehot[0] & taken_onehot[1]) == '0)
  `SMN_ASSERT(OfferedEntryUsed0, offer_valid_q[0] |-> used_q[offer_head[0]])
  `SMN_ASSERT(OfferedEntryUsed1, offer_valid_q[1] |-> used_q[offer_head[1]])

`ifndef SYNTHESIS
  // Every used entry sits in exactly one list, so walking the lists must
  // count the occupancy and meet no free entry
  always @(posedge clk_i) begin
    int unsigned listed;
    logic [EntryW-1:0] cursor;
    if (rst_ni) begin
      listed = 0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        if (nonempty_q[s]) begin
          cursor = head_q[s];
          for (int unsigned k = 0; k < DEPTH; k++) begin
            listed++;
            if (!used_q[cursor]) begin
              $error("slice list %0d holds a free entry", s);
            end
            if (cursor == tail_q[s]) begin
              break;
            end
            cursor = next_q[cursor];
          end
        end
      end
      if (listed != int'(used_count)) begin
        $error("slice lists hold %0d entries, %0d are used", listed, used_count);
      end
    end
  end
`endif

endmodule
