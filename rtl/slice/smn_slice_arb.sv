// Stage A of the slice pipeline: one pass a cycle into T1
//
// Tracker passes (completions and woken retries) go first, then new requests
// from the input buffer, then maintenance, which moves ahead of new requests
// once it has waited MaintPatience cycles (ScrubPatience for a scrub step).
// Flush steps and scrub steps take turns when both can go. No pass may read
// its tag bank in the cycle that the pass issued four cycles earlier writes
// it, or enter a set that a pass in T1 to T4 holds. New requests and
// maintenance take the lowest free tracker here, and two trackers are kept
// back for maintenance.

`include "smn_assert.svh"

module smn_slice_arb
  import smn_pkg::*;
  import smn_slice_pkg::*;
  import smn_arb_pkg::*;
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
    input logic init_done_next_i,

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

  // ---------------------------------------------------------------------
  // Sets and banks in T1 to T4
  // ---------------------------------------------------------------------

  logic           [   InFlight-1:0] flight_valid_q;
  set_t           [   InFlight-1:0] flight_set_q;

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
  // Input buffer and the pick among new requests
  // ---------------------------------------------------------------------

  // Requests are registered at the slice's edge before any decode, because
  // the router drives them late in the cycle from across the die. The
  // buffer's ready keeps room for the request held here. The register loads
  // every cycle and edge_valid_q qualifies it, so the port's valid enables
  // no wide register.
  logic       arrival;
  logic       edge_valid_q;
  slice_req_t edge_req_q;

  assign arrival = req_valid_i && req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_valid_q <= 1'b0;
    end else begin
      edge_valid_q <= arrival;
    end
  end

  always_ff @(posedge clk_i) begin
    edge_req_q <= req_i;
  end

  logic                     accept;
  logic                     new_ok;
  logic                     new_candidate;
  slice_req_t               picked;
  logic                     picked_illegal;
  entry_vec_t               buffer_valid;
  slice_req_t [Entries-1:0] buffer_entry;
  agent_vec_t [Entries-1:0] buffer_agent;
  entry_vec_t               pick;
  entry_vec_t               cand_ok;
  logic                     buffer_empty;

  smn_arb_buffer #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS)
  ) u_buffer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_i),
      .req_valid_i     (edge_valid_q),
      .req_i           (edge_req_q),
      .arrival_i       (arrival),
      .req_ready_o     (req_ready_o),
      .accept_o        (accept),
      .flight_valid_i  (flight_valid_q),
      .flight_set_i    (flight_set_q),
      .candidate_o     (new_candidate),
      .take_new_i      (take_new),
      .picked_o        (picked),
      .picked_illegal_o(picked_illegal),
      .valid_o         (buffer_valid),
      .entry_o         (buffer_entry),
      .entry_agent_o   (buffer_agent),
      .pick_o          (pick),
      .cand_ok_o       (cand_ok),
      .buffer_empty_o  (buffer_empty)
  );

  assign new_ok = new_candidate && free_for_request;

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
  logic                       maint_held_d;
  logic                       maint_held_q;
  logic                       maint_ready_q;
  maint_req_t                 maint_q;

  // The port has a copy of the ready of its own, away from the step
  // register's wide enable
  (* keep = "true" *)logic                       maint_ready_port_q;

  assign maint_ready_o = maint_ready_port_q;

  always_comb begin
    maint_held_d = maint_held_q;
    if (take_flush) begin
      maint_held_d = 1'b0;
    end else if (maint_valid_i && maint_ready_q) begin
      maint_held_d = 1'b1;
    end
  end

  // The ready is formed from its next value, so the port leaves a flop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_held_q       <= 1'b0;
      maint_ready_q      <= 1'b0;
      maint_ready_port_q <= 1'b0;
    end else begin
      maint_held_q       <= maint_held_d;
      maint_ready_q      <= init_done_next_i && !maint_held_d;
      maint_ready_port_q <= init_done_next_i && !maint_held_d;
    end
  end

  // The step register loads on the ready alone and holds a step only while
  // maint_held_q is set, which keeps the port's valid off its wide enable
  always_ff @(posedge clk_i) begin
    if (maint_ready_q) begin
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
  // Retirement, scrub trackers and the allowance toward the router
  // ---------------------------------------------------------------------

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

  localparam int unsigned HeldNeed = unsigned'($clog2(TRACKERS + Entries + 1));
  localparam int unsigned HeldW = (HeldNeed > TrackerIdW) ? HeldNeed : TrackerIdW;
  localparam int unsigned UnseenW = $clog2(Entries + 4);

  logic                                    retire_counted;
  agent_id_t                               retire_owner;
  logic       [NumAgents-1:0][  HeldW-1:0] held;
  logic       [NumAgents-1:0][UnseenW-1:0] unseen_count;
  agent_vec_t [          1:0]              recent_picks;

  smn_arb_allowance #(
      .TRACKERS   (TRACKERS),
      .AGENT_LINES(AGENT_LINES),
      .ENTRIES    (Entries)
  ) u_allowance (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tracker_limit_i (cfg_i.agent_tracker_limit),
      .rdat_room_i     (rdat_room_i),
      .accept_i        (accept),
      .req_i           (edge_req_q),
      .take_new_i      (take_new),
      .picked_i        (picked),
      .alloc_valid_i   (alloc_valid_q),
      .alloc_i         (alloc_q),
      .alloc_mask_i    (alloc_mask_q),
      .retire_tracker_i(retire_tracker),
      .retire_agent_i  (tracker_retire_agent_i),
      .req_allowance_o (req_allowance_o),
      .retire_counted_o(retire_counted),
      .retire_owner_o  (retire_owner),
      .held_o          (held),
      .unseen_o        (unseen_count),
      .recent_picks_o  (recent_picks)
  );

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  `SMN_ASSERT_KNOWN(PassRequestValidKnown, pass_request_valid_i)
  `SMN_ASSERT_VALID_KNOWN(PassRequestKnown, pass_request_valid_i, pass_request_i)
  `SMN_ASSERT_KNOWN(MaintValidKnown, maint_valid_i)
  `SMN_ASSERT_VALID_KNOWN(MaintKnown, maint_valid_i, maint_i)
  `SMN_ASSERT_VALID_KNOWN(HeldMaintKnown, maint_held_q, maint_q)
  `SMN_ASSERT(MaintReadyFormed, maint_ready_q == (init_done_i && !maint_held_q))
  `SMN_ASSERT(MaintReadyCopy, maint_ready_port_q == maint_ready_q)
  `SMN_ASSERT_KNOWN(ScrubValidKnown, scrub_valid_i)
  `SMN_ASSERT_VALID_KNOWN(ScrubKnown, scrub_valid_i, scrub_i)
  `SMN_ASSERT(ScrubStepOnly, scrub_valid_i |-> scrub_i.kind == MaintScrub)
  `SMN_ASSERT(ScrubTakenWhenOffered, scrub_taken_o |-> scrub_valid_i)
  `SMN_ASSERT_KNOWN(FreeKnown, tracker_free_i)
  `SMN_ASSERT_KNOWN(RetireValidKnown, tracker_retire_valid_i)
  `SMN_ASSERT_VALID_KNOWN(RetireKnown, tracker_retire_valid_i, {tracker_retire_tracker_i,
                                                                tracker_retire_agent_i})
  `SMN_ASSERT_KNOWN(InitDoneKnown, init_done_i)
  `SMN_ASSERT_KNOWN(PassValidKnown, pass_valid_o)
  `SMN_ASSERT_VALID_KNOWN(PassKnown, pass_valid_o, pass_o)
  `SMN_ASSERT_KNOWN(AllocValidKnown, alloc_valid_o)
  `SMN_ASSERT_VALID_KNOWN(AllocKnown, alloc_valid_o, alloc_o)

  `SMN_ASSERT(RetireAgentInRange,
              tracker_retire_valid_i |-> 32'(tracker_retire_agent_i) < NumAgents)
  `SMN_ASSERT(RetireTrackerInRange,
              tracker_retire_valid_i |-> 32'(tracker_retire_tracker_i) < TRACKERS)
  `SMN_ASSERT(OnePassSource, $onehot0({take_track, take_maint, take_new}))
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
      picked_agent_d = buffer_empty ? agent_onehot(edge_req_q.agent) : '0;
      for (int unsigned i = 0; i < Entries; i++) begin
        picked_agent_d |= buffer_agent[i] & {NumAgents{pick[i]}};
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

  // Busy trackers against the agents' counts
  logic busy_ok;
  logic retire_ok;
  agent_vec_t busy_nonzero;

  always_comb begin
    int unsigned total;
    total = 0;
    busy_nonzero = '0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      busy_nonzero[a] = busy_q[a] != '0;
      total += 32'(busy_q[a]) + 32'(picked_agent_q[a]);
    end
    busy_ok   = total <= TRACKERS;
    retire_ok = !retire_counted || |(agent_onehot(retire_owner) & (picked_agent_q | busy_nonzero));
  end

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
      unseen = 32'(recent_picks[0][a]) + 32'(recent_picks[1][a]);
      for (int unsigned i = 0; i < Entries; i++) begin
        queued += 32'(buffer_valid[i] && buffer_agent[i][a]);
        unseen += 32'(buffer_valid[i] && line_agents(buffer_entry[i]) [a]);
      end
      if (32'(held[a]) != 32'(busy_q[a]) + 32'(picked_agent_q[a]) + queued) begin
        held_ok = 1'b0;
      end
      if (32'(unseen_count[a]) != unseen) begin
        unseen_ok = 1'b0;
      end
      allowance_spent[a] = (req_allowance_o[a] == '0) && (held[a] != '0);
    end
  end

  `SMN_ASSERT(HeldMatchesBusyAndBuffered, held_ok)
  `SMN_ASSERT(UnseenMatchesBufferedAndPicked, unseen_ok)
  `SMN_COVER(CoverAllowanceSpent, |allowance_spent)
`endif

endmodule
