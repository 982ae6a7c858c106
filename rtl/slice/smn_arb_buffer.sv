// Input buffer of the slice arbiter and its pick among new requests
//
// Up to eight new requests wait here for their bank and set, for an older
// request to their line, or for a free tracker. Each cycle we offer the best
// candidate: the old batch before later arrivals, then round robin over
// agents and classes, then age. An arrival may bypass the buffer only when it
// is empty, which keeps its line compares off the pick path. Arrivals come
// from the slice's edge register, which the router fills a cycle ahead, so
// the ready keeps a place free for the request already in that register.

`include "smn_assert.svh"

module smn_arb_buffer
  import smn_pkg::*;
  import smn_slice_pkg::*;
  import smn_arb_pkg::*;
#(
    parameter  int unsigned NUM_SLICES = 16,
    parameter  int unsigned SETS       = 2048,
    localparam int unsigned Entries    = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Request from the edge register, which always finds room, and the
    // handshake at the port that fills that register for the next cycle
    input  logic       req_valid_i,
    input  slice_req_t req_i,
    input  logic       arrival_i,
    output logic       req_ready_o,
    output logic       accept_o,

    // Sets of the passes in T1 to T4
    input logic [InFlight-1:0] flight_valid_i,
    input set_t [InFlight-1:0] flight_set_i,

    // Pick
    output logic       candidate_o,
    input  logic       take_new_i,
    output slice_req_t picked_o,
    output logic       picked_illegal_o,

    // Contents, for the arbiter's own checks
    output logic       [Entries-1:0] valid_o,
    output slice_req_t [Entries-1:0] entry_o,
    output agent_vec_t [Entries-1:0] entry_agent_o,
    output logic       [Entries-1:0] pick_o,
    output logic       [Entries-1:0] cand_ok_o,
    output logic                     buffer_empty_o
);

  localparam int unsigned SliceBits = unsigned'($clog2(NUM_SLICES));
  localparam int unsigned SetBits = unsigned'($clog2(SETS));
  localparam int unsigned SetLsb = LineOffsetW + SliceBits;

  typedef logic [Entries-1:0] entry_vec_t;

  // Address fields; each helper takes the whole address and reads a part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of(addr_t addr);
    return set_t'(addr[SetLsb+:SetBits]);
  endfunction

  function automatic line_addr_t line_of(addr_t addr);
    return addr[AddrW-1:LineOffsetW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A request that fails the port checks is refused by its lookup with
  // ErrProtocol: a core ID other than the port, or an Atomic with a reserved
  // operation or an address not aligned to its size
  function automatic logic illegal_of(slice_req_t request);
    logic wrong_core;
    logic bad_atomic;
    wrong_core = (32'(request.agent) < NumCores) &&
        (request.req.core_id != request.agent[CoreW-1:0]);
    bad_atomic = (request.req.opcode == OpAtomic) &&
        ((request.req.atomic_op > AtomicUmin) || (request.req.addr[1:0] != 2'b00) ||
         (request.req.atomic_size == AtomicSize64 && request.req.addr[2]));
    return wrong_core || bad_atomic;
  endfunction

  // Buffer
  entry_vec_t                       valid_q;
  entry_vec_t                       valid_d;
  entry_vec_t                       old_q;
  entry_vec_t                       old_d;
  entry_vec_t                       blocked_next_q;
  entry_vec_t                       blocked_next_d;
  entry_vec_t [        Entries-1:0] older_q;
  entry_vec_t [        Entries-1:0] older_d;
  entry_vec_t [        Entries-1:0] depends_q;
  entry_vec_t [        Entries-1:0] depends_d;
  slice_req_t [        Entries-1:0] entry_q;
  entry_vec_t                       entry_illegal_q;
  agent_vec_t [        Entries-1:0] entry_agent_q;

  logic                             accept;
  entry_vec_t                       arrival_same_line;
  entry_vec_t                       write_onehot;
  logic       [$clog2(Entries)-1:0] write_index;
  logic                             write_any;

  logic                             room_d;
  logic                             room_q;

  // The ready leaves a copy of the room flag that drives nothing else, so
  // that the buffer's own load is kept off the port
  (* keep = "true" *)logic                             ready_q;

  assign req_ready_o = ready_q;
  assign accept = req_valid_i;

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      arrival_same_line[i] = valid_q[i] && line_of(entry_q[i].req.addr) == line_of(req_i.req.addr);
    end
  end

  smn_lowest_one #(
      .N(Entries)
  ) u_write_slot (
      .in_i    (~valid_q),
      .onehot_o(write_onehot),
      .index_o (write_index),
      .valid_o (write_any)
  );

  // Round robin as a rank: the old batch first, then agents from agent_ptr_q
  // upward and wrapping, then classes likewise, then age. The ranks come
  // from registers only, so their compares run beside the eligibility logic.
  typedef logic [11:0] rank_t;

  logic       [            AgentW-1:0] agent_ptr_q;
  logic       [              ClassW:0] class_ptr_q;
  logic                                buffer_empty;
  logic                                arrival_ok;
  logic                                arrival_blocked;
  entry_vec_t                          cand_waits;
  entry_vec_t                          cand_blocked;
  entry_vec_t                          cand_ok;
  rank_t      [           Entries-1:0] rank;
  entry_vec_t [           Entries-1:0] ahead;
  entry_vec_t                          pick;
  slice_req_t                          picked;
  logic                                picked_illegal;
  logic       [$bits(slice_req_t)-1:0] picked_bits;

  assign buffer_empty = !(|valid_q);
  assign arrival_blocked = set_blocked(set_of(req_i.req.addr), flight_valid_i, flight_set_i);
  assign arrival_ok = accept && buffer_empty && !arrival_blocked;

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      cand_waits[i] = |(depends_q[i] & valid_q);
      cand_blocked[i] = blocked_next_q[i] ||
          (flight_valid_i[0] && flight_set_i[0] == set_of(entry_q[i].req.addr));
      cand_ok[i] = valid_q[i] && !cand_waits[i] && !cand_blocked[i];
      rank[i] = {
        !old_q[i],
        entry_q[i].agent < agent_ptr_q,
        entry_q[i].agent,
        {1'b0, entry_q[i].req.cls} < class_ptr_q,
        entry_q[i].req.cls
      };
    end
    for (int unsigned i = 0; i < Entries; i++) begin
      for (int unsigned j = 0; j < Entries; j++) begin
        ahead[i][j] = rank[i] < rank[j] || (rank[i] == rank[j] && older_q[i][j]);
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      pick[i] = cand_ok[i];
      for (int unsigned j = 0; j < Entries; j++) begin
        if (j != i) begin
          pick[i] &= !cand_ok[j] || ahead[i][j];
        end
      end
    end
    picked_bits = buffer_empty ? {req_i} : '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      picked_bits |= {entry_q[i]} & {$bits(slice_req_t) {pick[i]}};
    end
    picked = slice_req_t'(picked_bits);
    picked_illegal = buffer_empty && illegal_of(req_i);
    for (int unsigned i = 0; i < Entries; i++) begin
      picked_illegal |= pick[i] && entry_illegal_q[i];
    end
  end

  assign candidate_o = |cand_ok || arrival_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agent_ptr_q <= '0;
      class_ptr_q <= '0;
    end else if (take_new_i) begin
      agent_ptr_q <= picked.agent + 1'b1;
      class_ptr_q <= {1'b0, picked.req.cls} + 1'b1;
    end
  end

  // Buffer update
  entry_vec_t leave;
  entry_vec_t stay;
  entry_vec_t written;
  logic       arrival_later;
  entry_vec_t entry_later;

  assign leave = take_new_i ? pick : '0;
  assign stay = valid_q & ~leave;
  assign written = (accept && !(take_new_i && buffer_empty)) ? write_onehot : '0;

  always_comb begin
    arrival_later = blocked_later(set_of(req_i.req.addr), flight_valid_i, flight_set_i);
    for (int unsigned i = 0; i < Entries; i++) begin
      entry_later[i] = blocked_later(set_of(entry_q[i].req.addr), flight_valid_i, flight_set_i);
    end
  end

  always_comb begin
    valid_d   = stay | written;
    older_d   = older_q;
    depends_d = depends_q;
    for (int unsigned i = 0; i < Entries; i++) begin
      blocked_next_d[i] = written[i] ? arrival_later : entry_later[i];
      if (written[i]) begin
        older_d[i]   = '0;
        depends_d[i] = arrival_same_line & stay;
      end
    end
    for (int unsigned i = 0; i < Entries; i++) begin
      for (int unsigned j = 0; j < Entries; j++) begin
        if (written[j]) begin
          older_d[i][j]   = stay[i];
          depends_d[i][j] = 1'b0;
        end
      end
    end

    // When the old batch has drained, everything waiting becomes the old batch
    if (|(old_q & stay)) begin
      old_d = old_q & stay;
    end else begin
      old_d = stay | written;
    end
  end

  // The ready is registered, because the router reads it late in its cycle.
  // It promises a place in the buffer to the request that the port may hand
  // over in the next cycle, which lands a cycle after that, so one place must
  // be free beyond the request that enters the edge register now. The valid
  // at the port comes too late for this register, so we count a request
  // into the edge register whenever the ready was high. Both outcomes of the
  // late take_new_i are formed ahead of it.
  function automatic logic room_after(entry_vec_t next, logic arrival);
    return ($countones(~next) >= 2) || (!(&next) && !arrival);
  endfunction

  entry_vec_t next_if_taken;
  entry_vec_t next_if_kept;
  logic       room_if_taken;
  logic       room_if_kept;

  assign next_if_taken = (valid_q & ~pick) | ((accept && !buffer_empty) ? write_onehot : '0);
  assign next_if_kept  = valid_q | (accept ? write_onehot : '0);

  assign room_if_taken = room_after(next_if_taken, room_q);
  assign room_if_kept = room_after(next_if_kept, room_q);
  assign room_d = init_done_i && (take_new_i ? room_if_taken : room_if_kept);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q  <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      room_q  <= room_d;
      ready_q <= room_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      old_q <= '0;
      blocked_next_q <= '0;
      older_q <= '0;
      depends_q <= '0;
    end else begin
      valid_q <= valid_d;
      old_q <= old_d;
      blocked_next_q <= blocked_next_d;
      older_q <= older_d;
      depends_q <= depends_d;
    end
  end

  // Payloads are read only behind their valid bits
  always_ff @(posedge clk_i) begin
    if (|written) begin
      entry_q[write_index] <= req_i;
      entry_agent_q[write_index] <= agent_onehot(req_i.agent);
      entry_illegal_q[write_index] <= illegal_of(req_i);
    end
  end

  assign accept_o = accept;
  assign picked_o = picked;
  assign picked_illegal_o = picked_illegal;
  assign valid_o = valid_q;
  assign entry_o = entry_q;
  assign entry_agent_o = entry_agent_q;
  assign pick_o = pick;
  assign cand_ok_o = cand_ok;
  assign buffer_empty_o = buffer_empty;

  // Assertions
  `SMN_ASSERT_KNOWN(ReqValidKnown, req_valid_i)
  `SMN_ASSERT_VALID_KNOWN(ReqKnown, req_valid_i, req_i)
  `SMN_ASSERT(ReqAgentInRange, req_valid_i |-> 32'(req_i.agent) < NumAgents)
  `SMN_ASSERT(OneCandidate, $onehot0(pick))
  `SMN_ASSERT(WriteIntoFreeSlot, (written & valid_q) == '0)
  `SMN_ASSERT(WriteSlotFound, accept |-> write_any)
  `SMN_ASSERT(ArrivalOnlyWithRoom, arrival_i |-> req_ready_o)
  `SMN_ASSERT(ReadyCopy, ready_q == room_q)
  `SMN_ASSERT(RoomForEdgeRequest, req_ready_o && req_valid_i |-> $countones(~valid_q) >= 2)

  // A request passes the buffer only when it is empty
  `SMN_ASSERT(BypassOnlyEmpty, take_new_i && !(|pick) |-> buffer_empty && accept)

  `SMN_COVER(CoverBypass, take_new_i && buffer_empty)
  `SMN_COVER(CoverBufferFull, &valid_q)
  `SMN_COVER(CoverAgentAtLimitPassed, take_new_i && |(valid_q & ~cand_ok))

`ifndef SYNTHESIS
  // Same-line order and the per-entry copies, from the entries themselves
  logic line_order_ok;
  logic copies_ok;

  always_comb begin
    line_order_ok = 1'b1;
    copies_ok = 1'b1;
    for (int unsigned i = 0; i < Entries; i++) begin
      if (leave[i]) begin
        for (int unsigned j = 0; j < Entries; j++) begin
          if (j != i && valid_q[j] && older_q[j][i] && line_of(
                  entry_q[j].req.addr
              ) == line_of(
                  entry_q[i].req.addr
              )) begin
            line_order_ok = 1'b0;
          end
        end
      end
      if (valid_q[i]) begin
        if (entry_agent_q[i] != agent_onehot(
                entry_q[i].agent
            ) || cand_blocked[i] != set_blocked(
                set_of(entry_q[i].req.addr), flight_valid_i, flight_set_i
            )) begin
          copies_ok = 1'b0;
        end
      end
    end
  end

  `SMN_ASSERT(BufferedSameLineInOrder, line_order_ok)
  `SMN_ASSERT(EntryCopiesAgree, copies_ok)
`endif

endmodule
