// Stage A of the slice pipeline: one pass a cycle into T1
//
// Tracker passes (completions and woken retries) go first, then new requests
// from an eight-entry input buffer, then maintenance, which moves ahead of new
// requests once it has waited MaintPatience cycles (ScrubPatience for a scrub
// step). Flush steps and scrub steps take turns when both can go. No pass may
// read its tag bank in the cycle that the pass issued four cycles earlier
// writes it, or enter a set that a pass in T1 to T4 holds, so we choose among
// all buffered requests: the old batch before later arrivals, then round robin
// over agents and classes, then age, and never a request ahead of an older one
// for the same line. New requests and maintenance take the lowest free tracker
// here, and two trackers are kept back for maintenance. Per agent we also tell
// the router how many more requests we can take (its tracker limit less what
// it holds and has buffered here), so requests of an agent at its limit wait
// in that agent's own port buffer. A buffered request is never held back by
// its agent's limit, so it cannot block the buffer even after the limit drops.

`include "smn_assert.svh"

module smn_slice_arb
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned SETS = 2048,
    parameter int unsigned TRACKERS = 48,
    parameter int unsigned AGENT_LINES = 8,
    localparam int unsigned RoomW = $clog2(AGENT_LINES + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Only the tracker limit is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input slice_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // New requests from the router
    input  logic                                       req_valid_i,
    input  slice_req_t                                 req_i,
    output logic                                       req_ready_o,
    output logic       [NumAgents-1:0][AllowanceW-1:0] req_allowance_o,

    // Completion passes and woken retries from the trackers
    input  logic  pass_request_valid_i,
    input  pass_t pass_request_i,
    output logic  pass_request_ready_o,

    // Flush and clean steps from the monitor
    input  logic       maint_valid_i,
    input  maint_req_t maint_i,
    output logic       maint_ready_o,

    // Scrub steps, held by the walk until taken
    input  logic       scrub_valid_i,
    input  maint_req_t scrub_i,
    output logic       scrub_taken_o,

    // Room for a hit's array read four cycles on; completion passes never read
    input logic hit_read_ready_i,

    // Room under each agent's response-line cap in the data array
    input logic [NumAgents-1:0][RoomW-1:0] rdat_room_i,

    // Trackers
    input  logic           [TRACKERS-1:0] tracker_free_i,
    input  logic                          tracker_retire_valid_i,
    input  tracker_id_t                   tracker_retire_tracker_i,
    input  agent_id_t                     tracker_retire_agent_i,
    output logic                          alloc_valid_o,
    output tracker_alloc_t                alloc_o,

    // T1
    output logic  pass_valid_o,
    output pass_t pass_o
);

  localparam int unsigned Entries = 8;
  localparam int unsigned SliceBits = unsigned'($clog2(NUM_SLICES));
  localparam int unsigned SetBits = unsigned'($clog2(SETS));
  localparam int unsigned SetLsb = LineOffsetW + SliceBits;
  localparam int unsigned InFlight = 4;
  localparam int unsigned MaintPatience = 8;
  localparam int unsigned WaitW = unsigned'($clog2(MaintPatience + 1));

  // A scrub step at the shortest interval would otherwise take one pass in
  // nine from full-rate hits. At 64 it takes at most one in 65 and still waits
  // far less than the Q cycles a pass may wait.
  localparam int unsigned ScrubPatience = 64;
  localparam int unsigned ScrubWaitW = unsigned'($clog2(ScrubPatience + 1));
  localparam int unsigned ScrubTrackers = ReservedTrackers;
  localparam int unsigned ScrubCountW = unsigned'($clog2(ScrubTrackers + 1));
  localparam int unsigned CountLeaves = 64;

  typedef logic [TRACKERS-1:0] tracker_vec_t;
  typedef logic [Entries-1:0] entry_vec_t;
  typedef logic [TrackerIdW-1:0] count_t;

  logic take_track;
  logic take_maint;
  logic take_flush;
  logic take_scrub;
  logic take_new;
  logic pass_valid_d;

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

  function automatic agent_vec_t agent_onehot(agent_id_t agent);
    agent_vec_t onehot;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      onehot[a] = agent == agent_id_t'(a);
    end
    return onehot;
  endfunction

  // ---------------------------------------------------------------------
  // Sets and banks in T1 to T4
  // ---------------------------------------------------------------------

  logic [InFlight-1:0] flight_valid_q;
  set_t [InFlight-1:0] flight_set_q;

  function automatic logic set_blocked(set_t set, logic [InFlight-1:0] valid,
                                       set_t [InFlight-1:0] sets);
    logic blocked;
    blocked = 1'b0;
    for (int unsigned k = 0; k < InFlight; k++) begin
      blocked |= valid[k] && sets[k] == set;
    end
    // The oldest of them writes its row while this pass reads
    blocked |= valid[InFlight-1] && sets[InFlight-1][1:0] == set[1:0];
    return blocked;
  endfunction

  // Blocked next cycle by the passes now in T1 to T3, which will then be in
  // T2 to T4; only the pass issued this cycle is left to compare next cycle
  function automatic logic blocked_later(set_t set, logic [InFlight-1:0] valid,
                                         set_t [InFlight-1:0] sets);
    logic blocked;
    blocked = 1'b0;
    for (int unsigned k = 0; k < InFlight - 1; k++) begin
      blocked |= valid[k] && sets[k] == set;
    end
    blocked |= valid[InFlight-2] && sets[InFlight-2][1:0] == set[1:0];
    return blocked;
  endfunction

  // ---------------------------------------------------------------------
  // Trackers
  // ---------------------------------------------------------------------

  logic                             alloc_valid_q;
  tracker_alloc_t                   alloc_q;
  tracker_vec_t                     alloc_mask_q;
  tracker_vec_t                     free_now;
  tracker_vec_t                     free_onehot;
  tracker_id_t                      free_index;
  logic                             free_any;
  logic           [            2:0] free_count_d;
  logic           [            2:0] free_count_q;
  logic           [            2:0] free_count;
  logic           [ScrubCountW-1:0] scrub_count_q;
  logic                             free_for_request;
  logic                             free_for_maint;

  // The tracker taken last cycle still shows as free for one more cycle
  assign free_now = tracker_free_i & ~alloc_mask_q;

  smn_lowest_one #(
      .N(TRACKERS)
  ) u_free_tracker (
      .in_i    (free_now),
      .onehot_o(free_onehot),
      .index_o (free_index),
      .valid_o (free_any)
  );

  // Free trackers counted up to four, as a tree
  function automatic logic [2:0] count_to_four(tracker_vec_t vec);
    logic [2:0] node[2*CountLeaves-1];
    logic [3:0] sum;
    for (int unsigned i = 0; i < CountLeaves; i++) begin
      node[CountLeaves-1+i] = (i < TRACKERS) ? {2'b00, vec[i]} : 3'd0;
    end
    for (int i = int'(CountLeaves) - 2; i >= 0; i--) begin
      sum = {1'b0, node[2*i+1]} + {1'b0, node[2*i+2]};
      node[i] = (sum > 4'd4) ? 3'd4 : sum[2:0];
    end
    return node[0];
  endfunction

  assign free_count_d = count_to_four(free_now);

  // The count is a cycle old, so the tracker taken since then comes off; a
  // tracker retired meanwhile is seen a cycle late, which is only cautious
  assign free_count = free_count_q - {2'b00, alloc_valid_q};

  // A scrub step in a tracker takes one of the trackers kept for maintenance,
  // so requests may then go one tracker lower
  assign free_for_request = free_count > 3'(ReservedTrackers) - 3'(scrub_count_q);
  assign free_for_maint = free_count != '0;

  // ---------------------------------------------------------------------
  // Input buffer
  // ---------------------------------------------------------------------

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

  assign req_ready_o = init_done_i && !(&valid_q);
  assign accept = req_valid_i && req_ready_o;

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

  // ---------------------------------------------------------------------
  // Candidates: the buffered requests, or the arriving one when the buffer
  // is empty. Letting the arrival bypass only an empty buffer keeps its line
  // compares off the pick path, and an empty buffer holds nothing it could
  // overtake.
  // ---------------------------------------------------------------------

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
  logic                                new_ok;
  slice_req_t                          picked;
  logic                                picked_illegal;
  logic       [$bits(slice_req_t)-1:0] picked_bits;

  assign buffer_empty = !(|valid_q);
  assign arrival_blocked = set_blocked(set_of(req_i.req.addr), flight_valid_q, flight_set_q);
  assign arrival_ok = accept && buffer_empty && !arrival_blocked;

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      cand_waits[i] = |(depends_q[i] & valid_q);
      cand_blocked[i] = blocked_next_q[i] ||
          (flight_valid_q[0] && flight_set_q[0] == set_of(entry_q[i].req.addr));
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

  assign new_ok = (|cand_ok || arrival_ok) && free_for_request;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agent_ptr_q <= '0;
      class_ptr_q <= '0;
    end else if (take_new) begin
      agent_ptr_q <= picked.agent + 1'b1;
      class_ptr_q <= {1'b0, picked.req.cls} + 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Choice of the pass
  // ---------------------------------------------------------------------

  logic                       track_blocked;
  logic                       maint_blocked;
  logic                       track_ok;
  logic                       maint_ok;
  logic                       maint_urgent;
  logic           [WaitW-1:0] maint_wait_q;
  set_t                       maint_set;
  set_t                       maint_way_set;
  set_t                       maint_line_set;
  logic                       pass_valid_q;
  pass_t                      pass_q;
  pass_t                      pass_d;
  tracker_alloc_t             alloc_d;

  // A maintenance step is taken into a register of its own first, so that
  // maint_ready_o comes from a flop: the monitor drives the step and reads the
  // ready in the same cycle, and a path through the slice would cross the
  // block boundary twice. A step can be taken every other cycle.
  logic                       maint_held_q;
  maint_req_t                 maint_q;

  assign maint_ready_o = init_done_i && !maint_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_held_q <= 1'b0;
    end else if (take_flush) begin
      maint_held_q <= 1'b0;
    end else if (maint_valid_i && maint_ready_o) begin
      maint_held_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (maint_valid_i && maint_ready_o) begin
      maint_q <= maint_i;
    end
  end

  assign maint_way_set = set_t'(maint_q.set[SetBits-1:0]);
  assign maint_line_set = set_t'(maint_q.line_addr[SliceBits+:SetBits]);
  assign maint_set = (maint_q.kind == MaintFlushWay) ? maint_way_set : maint_line_set;

  assign track_blocked = set_blocked(pass_request_i.set, flight_valid_q, flight_set_q);
  assign maint_blocked = set_blocked(maint_set, flight_valid_q, flight_set_q);
  assign track_ok = init_done_i && pass_request_valid_i && !track_blocked &&
                    (hit_read_ready_i || pass_request_i.kind == PassComplete);
  assign maint_ok = init_done_i && maint_held_q && free_for_maint && !maint_blocked &&
      hit_read_ready_i;
  assign maint_urgent = 32'(maint_wait_q) == MaintPatience;

  // Scrub step, waiting and turning urgent like a flush step
  logic                  scrub_blocked;
  logic                  scrub_ok;
  logic                  scrub_room;
  logic                  scrub_urgent;
  logic [ScrubWaitW-1:0] scrub_wait_q;
  set_t                  scrub_set;

  assign scrub_set = set_t'(scrub_i.set[SetBits-1:0]);
  assign scrub_blocked = set_blocked(scrub_set, flight_valid_q, flight_set_q);
  assign scrub_ok = init_done_i && scrub_valid_i && free_for_maint && scrub_room &&
      !scrub_blocked && hit_read_ready_i;
  assign scrub_urgent = 32'(scrub_wait_q) == ScrubPatience;

  // Flush engine and scrub walk in turn, so neither can starve the other
  logic       scrub_turn_q;
  logic       scrub_pick;
  maint_req_t step;
  set_t       step_set;

  assign scrub_pick = scrub_ok && (!maint_ok || scrub_turn_q);
  assign step = scrub_pick ? scrub_i : maint_q;
  assign step_set = scrub_pick ? scrub_set : maint_set;

  assign take_track = track_ok;
  assign take_maint = !track_ok && (maint_ok || scrub_ok) &&
      ((maint_ok && maint_urgent) || (scrub_ok && scrub_urgent) || !new_ok);
  assign take_flush = take_maint && !scrub_pick;
  assign take_scrub = take_maint && scrub_pick;
  assign scrub_taken_o = take_scrub;
  assign take_new = !track_ok && !take_maint && init_done_i && new_ok && hit_read_ready_i;
  assign pass_valid_d = take_track || take_maint || take_new;

  assign pass_request_ready_o = take_track;

  always_comb begin
    pass_d = '0;
    alloc_d = '0;
    alloc_d.tracker = free_index;
    if (take_track) begin
      pass_d = pass_request_i;
    end else if (take_maint) begin
      pass_d.kind = PassMaint;
      pass_d.tracker = free_index;
      pass_d.opcode = (step.kind == MaintCleanShared) ? OpCleanShared : OpCleanInvalid;
      pass_d.line_addr = step.line_addr;
      pass_d.set = step_set;
      pass_d.maint_kind = step.kind;
      pass_d.way = step.way;
      alloc_d.maint = 1'b1;
      alloc_d.maint_req = step;
    end else begin
      pass_d.kind = PassLookup;
      pass_d.tracker = free_index;
      pass_d.opcode = picked.req.opcode;
      pass_d.illegal = picked_illegal;
      pass_d.line_addr = line_of(picked.req.addr);
      pass_d.set = set_of(picked.req.addr);
      pass_d.agent = picked.agent;
      pass_d.cls = picked.req.cls;
      pass_d.txn_id = picked.req.txn_id;
      alloc_d.request = picked;
    end
  end

  // ---------------------------------------------------------------------
  // Buffer update
  // ---------------------------------------------------------------------

  entry_vec_t leave;
  entry_vec_t stay;
  entry_vec_t written;
  logic       arrival_later;
  entry_vec_t entry_later;

  assign leave = take_new ? pick : '0;
  assign stay = valid_q & ~leave;
  assign written = (accept && !(take_new && buffer_empty)) ? write_onehot : '0;

  always_comb begin
    arrival_later = blocked_later(set_of(req_i.req.addr), flight_valid_q, flight_set_q);
    for (int unsigned i = 0; i < Entries; i++) begin
      entry_later[i] = blocked_later(set_of(entry_q[i].req.addr), flight_valid_q, flight_set_q);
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

  // ---------------------------------------------------------------------
  // Counters and pipeline registers
  // ---------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= '0;
      maint_wait_q <= '0;
      scrub_wait_q <= '0;
      scrub_turn_q <= 1'b0;
      flight_valid_q <= '0;
      flight_set_q <= '0;
      pass_valid_q <= 1'b0;
      pass_q <= '0;
      alloc_valid_q <= 1'b0;
      alloc_q <= '0;
      alloc_mask_q <= '0;
    end else begin
      free_count_q <= free_count_d;
      if (take_flush || !maint_held_q) begin
        maint_wait_q <= '0;
      end else if (!maint_urgent) begin
        maint_wait_q <= maint_wait_q + 1'b1;
      end
      if (take_scrub || !scrub_valid_i) begin
        scrub_wait_q <= '0;
      end else if (!scrub_urgent) begin
        scrub_wait_q <= scrub_wait_q + 1'b1;
      end
      if (take_maint) begin
        scrub_turn_q <= take_flush;
      end
      flight_valid_q  <= {flight_valid_q[InFlight-2:0], pass_valid_d};
      flight_set_q[0] <= pass_d.set;
      for (int unsigned k = 1; k < InFlight; k++) begin
        flight_set_q[k] <= flight_set_q[k-1];
      end
      pass_valid_q <= pass_valid_d;
      pass_q <= pass_d;
      alloc_valid_q <= take_new || take_maint;
      alloc_q <= alloc_d;
      alloc_mask_q <= (take_new || take_maint) ? free_onehot : '0;
    end
  end

  assign pass_valid_o = pass_valid_q;
  assign pass_o = pass_q;
  assign alloc_valid_o = alloc_valid_q;
  assign alloc_o = alloc_q;

  // ---------------------------------------------------------------------
  // Allowance toward the router
  // ---------------------------------------------------------------------

  // An agent's requests here are those accepted and not yet retired: busy,
  // just picked or buffered. The allowance in cycle t counts every request
  // accepted before t, which the router relies on to stay exact. It is
  // capped at AllowanceMax, which is more than the router ever holds in
  // flight toward one slice, so the cap never holds a request back.
  localparam int unsigned HeldNeed = unsigned'($clog2(TRACKERS + Entries + 1));
  localparam int unsigned HeldW = (HeldNeed > TrackerIdW) ? HeldNeed : TrackerIdW;
  localparam int unsigned AllowanceMax = (1 << AllowanceW) - 1;

  typedef logic [HeldW-1:0] held_t;
  typedef logic [AllowanceW-1:0] allowance_t;

  // Owner of every tracker, written from the allocation register a cycle
  // after the pick, which is long before the tracker can retire. Maintenance
  // trackers count for no agent.
  tracker_vec_t counted_q;
  agent_id_t [TRACKERS-1:0] owner_q;

  tracker_vec_t retire_tracker;

  assign retire_tracker = tracker_retire_valid_i ? tracker_vec_t'(1) << tracker_retire_tracker_i :
      '0;

  // Scrub steps hold at most as many trackers as are kept for maintenance.
  // The data array scrubs one line at a time, about one every six cycles,
  // so without a cap a walk over valid ways at INTERVAL 0 would pile up
  // steps in trackers until none were left for requests. Scrub trackers
  // retire through the ordinary retirement input.
  tracker_vec_t scrub_busy_q;
  logic         scrub_retire;

  assign scrub_retire = |(scrub_busy_q & retire_tracker);
  assign scrub_room   = 32'(scrub_count_q) < ScrubTrackers;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_busy_q  <= '0;
      scrub_count_q <= '0;
    end else begin
      scrub_count_q <= scrub_count_q + ScrubCountW'(take_scrub) - ScrubCountW'(scrub_retire);
      scrub_busy_q  <= scrub_busy_q & ~retire_tracker;
      if (alloc_valid_q && alloc_q.maint && alloc_q.maint_req.kind == MaintScrub) begin
        scrub_busy_q <= (scrub_busy_q & ~retire_tracker) | alloc_mask_q;
      end
    end
  end

  `SMN_ASSERT(ScrubTrackersCapped, 32'(scrub_count_q) <= ScrubTrackers)
  `SMN_ASSERT(ScrubCountMatches, 32'(scrub_count_q) == 32'($countones(scrub_busy_q)
              ) + 32'(alloc_valid_q && alloc_q.maint && alloc_q.maint_req.kind == MaintScrub))

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= '0;
    end else begin
      counted_q <= counted_q & ~retire_tracker;
      if (alloc_valid_q) begin
        counted_q <= (counted_q & ~retire_tracker & ~alloc_mask_q) |
            (alloc_q.maint ? '0 : alloc_mask_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (alloc_valid_q && !alloc_q.maint && alloc_mask_q[t]) begin
        owner_q[t] <= alloc_q.request.agent;
      end
    end
  end

  logic       retire_counted;
  agent_id_t  retire_owner;
  agent_vec_t accept_onehot;
  agent_vec_t retire_onehot;

  assign retire_counted = |(counted_q & retire_tracker);

  smn_onehot_mux #(
      .N(TRACKERS),
      .T(agent_id_t)
  ) u_retire_owner (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .in_i    (owner_q),
      .select_i(retire_tracker),
      .out_o   (retire_owner)
  );
  assign accept_onehot = accept ? agent_onehot(req_i.agent) : '0;
  assign retire_onehot = retire_counted ? agent_onehot(retire_owner) : '0;

  // Requests that the data array's line room does not count yet: accepted,
  // and picked less than two cycles ago, since the array counts a request
  // from the cycle after its allocation. Each counts for its agent and a
  // WriteStash also for its target, whatever the opcode, because the router
  // cannot tell which of the requests it holds will return data.
  function automatic agent_vec_t line_agents(slice_req_t request);
    agent_vec_t agents;
    agents = agent_onehot(request.agent);
    if (request.req.opcode == OpWriteStash) begin
      agents |= agent_onehot(agent_id_t'(request.req.stash_target));
    end
    return agents;
  endfunction

  typedef logic [$clog2(Entries + 4)-1:0] unseen_t;

  agent_vec_t                 accept_lines;
  agent_vec_t                 pick_lines;
  agent_vec_t                 pick_lines_q;
  agent_vec_t                 pick_lines_qq;
  unseen_t    [NumAgents-1:0] unseen_q;
  unseen_t    [NumAgents-1:0] unseen_d;

  assign accept_lines = accept ? line_agents(req_i) : '0;
  assign pick_lines   = take_new ? line_agents(picked) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_lines_q  <= '0;
      pick_lines_qq <= '0;
    end else begin
      pick_lines_q  <= pick_lines;
      pick_lines_qq <= pick_lines_q;
    end
  end

  held_t      [NumAgents-1:0] held_q;
  held_t      [NumAgents-1:0] held_d;
  allowance_t [NumAgents-1:0] allowance_q;
  allowance_t [NumAgents-1:0] allowance_d;

  // Room under the tracker limit, and under the response-line cap as if
  // every request in flight would return data
  always_comb begin
    for (int unsigned a = 0; a < NumAgents; a++) begin
      logic [HeldW:0] limit_room;
      logic [HeldW:0] line_room;
      logic [HeldW:0] room;
      held_d[a] = held_q[a] + held_t'(accept_onehot[a]) - held_t'(retire_onehot[a]);
      unseen_d[a] = unseen_q[a] + unseen_t'(accept_lines[a]) - unseen_t'(pick_lines_qq[a]);
      limit_room = {1'b0, HeldW'(cfg_i.agent_tracker_limit)} - {1'b0, held_d[a]};
      line_room = (HeldW + 1)'(rdat_room_i[a]) - (HeldW + 1)'(unseen_d[a]);
      room = (line_room < limit_room) ? line_room : limit_room;
      if (limit_room[HeldW] || line_room[HeldW]) begin
        allowance_d[a] = '0;
      end else if (room > (HeldW + 1)'(AllowanceMax)) begin
        allowance_d[a] = allowance_t'(AllowanceMax);
      end else begin
        allowance_d[a] = allowance_t'(room);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      unseen_q <= '0;
      allowance_q <= '0;
    end else begin
      held_q <= held_d;
      unseen_q <= unseen_d;
      allowance_q <= allowance_d;
    end
  end

  assign req_allowance_o = allowance_q;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  `SMN_ASSERT_KNOWN(ReqValidKnown, req_valid_i)
  `SMN_ASSERT_VALID_KNOWN(ReqKnown, req_valid_i, req_i)
  `SMN_ASSERT_KNOWN(PassRequestValidKnown, pass_request_valid_i)
  `SMN_ASSERT_VALID_KNOWN(PassRequestKnown, pass_request_valid_i, pass_request_i)
  `SMN_ASSERT_KNOWN(MaintValidKnown, maint_valid_i)
  `SMN_ASSERT_VALID_KNOWN(MaintKnown, maint_valid_i, maint_i)
  `SMN_ASSERT_VALID_KNOWN(HeldMaintKnown, maint_held_q, maint_q)
  `SMN_ASSERT_KNOWN(ScrubValidKnown, scrub_valid_i)
  `SMN_ASSERT_VALID_KNOWN(ScrubKnown, scrub_valid_i, scrub_i)
  `SMN_ASSERT(ScrubStepOnly, scrub_valid_i |-> scrub_i.kind == MaintScrub)
  `SMN_ASSERT(ScrubTakenWhenOffered, scrub_taken_o |-> scrub_valid_i)
  `SMN_ASSERT_KNOWN(FreeKnown, tracker_free_i)
  `SMN_ASSERT_KNOWN(RetireValidKnown, tracker_retire_valid_i)
  `SMN_ASSERT_VALID_KNOWN(RetireKnown, tracker_retire_valid_i, {tracker_retire_tracker_i,
                                                                tracker_retire_agent_i})
  `SMN_ASSERT_KNOWN(RoomKnown, rdat_room_i)
  `SMN_ASSERT_KNOWN(InitDoneKnown, init_done_i)
  `SMN_ASSERT_KNOWN(PassValidKnown, pass_valid_o)
  `SMN_ASSERT_VALID_KNOWN(PassKnown, pass_valid_o, pass_o)
  `SMN_ASSERT_KNOWN(AllocValidKnown, alloc_valid_o)
  `SMN_ASSERT_VALID_KNOWN(AllocKnown, alloc_valid_o, alloc_o)

  `SMN_ASSERT(ReqAgentInRange, req_valid_i |-> 32'(req_i.agent) < NumAgents)
  `SMN_ASSERT(RetireAgentInRange,
              tracker_retire_valid_i |-> 32'(tracker_retire_agent_i) < NumAgents)
  `SMN_ASSERT(RetireTrackerInRange,
              tracker_retire_valid_i |-> 32'(tracker_retire_tracker_i) < TRACKERS)
  `SMN_ASSERT(RetireOfOwner, retire_counted |-> tracker_retire_agent_i == retire_owner)
  `SMN_ASSERT(OneCandidate, $onehot0(pick))
  `SMN_ASSERT(OnePassSource, $onehot0({take_track, take_maint, take_new}))
  `SMN_ASSERT(WriteIntoFreeSlot, (written & valid_q) == '0)
  `SMN_ASSERT(WriteSlotFound, accept |-> write_any)
  `SMN_ASSERT(TrackerAvailable, (take_new || take_maint) |-> free_any)

  // The tracker unit shows a new tracker busy from the cycle after alloc_valid_o
  `SMN_ASSERT(AllocOfFreeTracker, alloc_valid_o |-> tracker_free_i[alloc_o.tracker])
  `SMN_ASSERT(AllocSeenBusy, alloc_valid_o |=> !tracker_free_i[$past(alloc_o.tracker)])

  // Bank and set rules, recomputed from the passes issued
  `SMN_ASSERT(NoPassBeforeInit, pass_valid_d |-> init_done_i)
  `SMN_ASSERT(BankFreeAtT1, pass_valid_o && $past(pass_valid_o, 4) |-> pass_o.set[1:0] != $past
                            (pass_o.set[1:0], 4))
  `SMN_ASSERT(SetFreeAtT1, pass_valid_o |-> !($past(pass_valid_o, 1) && pass_o.set == $past
                           (pass_o.set, 1)) && !($past(pass_valid_o, 2) && pass_o.set == $past
                           (pass_o.set, 2)) && !($past(pass_valid_o, 3) && pass_o.set == $past
                           (pass_o.set, 3)) && !($past(pass_valid_o, 4) && pass_o.set == $past
                           (pass_o.set, 4)))

  // A request passes the buffer only when it is empty
  `SMN_ASSERT(BypassOnlyEmpty, take_new && !(|pick) |-> buffer_empty && accept)

  `SMN_ASSERT_KNOWN(AllowanceKnown, req_allowance_o)

  `SMN_COVER(CoverBypass, take_new && buffer_empty)
  `SMN_COVER(CoverBufferFull, &valid_q)
  `SMN_COVER(CoverAgentAtLimitPassed, take_new && |(valid_q & ~cand_ok))
  `SMN_COVER(CoverMaintUrgent, take_maint && new_ok)
  `SMN_COVER(CoverScrubUrgent, take_scrub && new_ok)
  `SMN_COVER(CoverScrubBesideFlush, take_maint && maint_ok && scrub_ok)
  `SMN_COVER(CoverTrackerBlocked, pass_request_valid_i && init_done_i && !track_ok)

`ifndef SYNTHESIS
  // Busy trackers per agent, kept for the checks only
  count_t     [NumAgents-1:0] busy_q;
  count_t     [NumAgents-1:0] busy_d;
  agent_vec_t                 picked_agent_q;
  agent_vec_t                 picked_agent_d;

  always_comb begin
    for (int unsigned a = 0; a < NumAgents; a++) begin
      busy_d[a] = busy_q[a] + count_t'(picked_agent_q[a]);
      if (retire_counted && retire_owner == agent_id_t'(a)) begin
        busy_d[a] = busy_d[a] - 1'b1;
      end
    end
    picked_agent_d = '0;
    if (take_new) begin
      picked_agent_d = buffer_empty ? agent_onehot(req_i.agent) : '0;
      for (int unsigned i = 0; i < Entries; i++) begin
        picked_agent_d |= entry_agent_q[i] & {NumAgents{pick[i]}};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      picked_agent_q <= '0;
    end else begin
      busy_q <= busy_d;
      picked_agent_q <= picked_agent_d;
    end
  end

  // A buffered request waits only for a tracker, its set or bank, or an
  // older request for its line, never for its agent's limit
  `SMN_ASSERT(
      BufferedPassesWhenFree,
      init_done_i && hit_read_ready_i && free_for_request && !track_ok && !maint_ok && !scrub_ok && |cand_ok |-> take_new)

  // Same-line order and the per-entry copies, from the entries themselves
  logic line_order_ok;
  logic copies_ok;
  logic busy_ok;
  logic retire_ok;
  agent_vec_t busy_nonzero;

  always_comb begin
    int unsigned total;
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
                set_of(entry_q[i].req.addr), flight_valid_q, flight_set_q
            )) begin
          copies_ok = 1'b0;
        end
      end
    end
    total = 0;
    busy_nonzero = '0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      busy_nonzero[a] = busy_q[a] != '0;
      total += 32'(busy_q[a]) + 32'(picked_agent_q[a]);
    end
    busy_ok   = total <= TRACKERS;
    retire_ok = !retire_counted || |(agent_onehot(retire_owner) & (picked_agent_q | busy_nonzero));
  end

  `SMN_ASSERT(BufferedSameLineInOrder, line_order_ok)
  `SMN_ASSERT(EntryCopiesAgree, copies_ok)
  `SMN_ASSERT(BusyWithinTrackers, busy_ok)
  `SMN_ASSERT(RetireOfBusyAgent, retire_ok)

  // The held count is the busy, picked and buffered requests of the agent,
  // and the unseen count those buffered or picked in the last two cycles
  logic held_ok;
  logic unseen_ok;
  agent_vec_t allowance_spent;

  always_comb begin
    held_ok = 1'b1;
    unseen_ok = 1'b1;
    allowance_spent = '0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      int unsigned queued;
      int unsigned unseen;
      queued = 0;
      unseen = 32'(pick_lines_q[a]) + 32'(pick_lines_qq[a]);
      for (int unsigned i = 0; i < Entries; i++) begin
        queued += 32'(valid_q[i] && entry_agent_q[i][a]);
        unseen += 32'(valid_q[i] && line_agents(entry_q[i]) [a]);
      end
      if (32'(held_q[a]) != 32'(busy_q[a]) + 32'(picked_agent_q[a]) + queued) begin
        held_ok = 1'b0;
      end
      if (32'(unseen_q[a]) != unseen) begin
        unseen_ok = 1'b0;
      end
      allowance_spent[a] = (allowance_q[a] == '0) && (held_q[a] != '0);
    end
  end

  `SMN_ASSERT(HeldMatchesBusyAndBuffered, held_ok)
  `SMN_ASSERT(UnseenMatchesBufferedAndPicked, unseen_ok)
  `SMN_COVER(CoverAllowanceSpent, |allowance_spent)
`endif

endmodule
