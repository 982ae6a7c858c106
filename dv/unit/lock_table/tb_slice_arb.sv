// Slice arbiter testbench: pick order, bank and set rules, tracker limits, the
// allowance shown to the router and the pass rate on uniform random traffic

`timescale 1ns / 1ps

module tb_slice_arb #(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned SETS = 2048
);
  import smn_pkg::*;
  import smn_slice_pkg::*;

  localparam int unsigned TRACKERS = 48;
  localparam int unsigned SliceBits = $clog2(NUM_SLICES);
  localparam int unsigned SetBits = $clog2(SETS);
  localparam int unsigned MaintPatience = 8;
  localparam int unsigned ScrubPatience = 64;
  localparam int unsigned AllowanceW = 3;
  localparam int unsigned AllowanceMax = (1 << AllowanceW) - 1;

  // ---------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------

  logic                                           clk;
  logic                                           rst_n;
  logic                                           init_done;
  logic                                           init_done_next;
  slice_cfg_t                                     cfg;
  logic                                           req_valid;
  slice_req_t                                     req;
  logic                                           req_ready;
  logic           [NumAgents-1:0][AllowanceW-1:0] allowance;
  logic                                           pr_valid;
  pass_t                                          pr;
  logic                                           pr_ready;
  logic                                           maint_valid;
  maint_req_t                                     maint;
  logic                                           maint_ready;
  logic                                           scrub_valid;
  maint_req_t                                     scrub;
  logic                                           scrub_taken;
  logic           [ TRACKERS-1:0]                 free;
  logic                                           retire_valid;
  tracker_id_t                                    retire_tracker;
  agent_id_t                                      retire_agent;
  logic           [NumAgents-1:0][           3:0] room;
  logic                                           alloc_valid;
  tracker_alloc_t                                 alloc;
  logic                                           pass_valid;
  pass_t                                          pass;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The tag banks' flag, which the arbiter also sees a cycle ahead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= init_done_next;
    end
  end

  smn_slice_arb #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS),
      .TRACKERS  (TRACKERS)
  ) dut (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .init_done_i             (init_done),
      .init_done_next_i        (init_done_next),
      .cfg_i                   (cfg),
      .req_valid_i             (req_valid),
      .req_i                   (req),
      .req_ready_o             (req_ready),
      .req_allowance_o         (allowance),
      .pass_request_valid_i    (pr_valid),
      .pass_request_i          (pr),
      .pass_request_ready_o    (pr_ready),
      .maint_valid_i           (maint_valid),
      .maint_i                 (maint),
      .maint_ready_o           (maint_ready),
      .scrub_valid_i           (scrub_valid),
      .scrub_i                 (scrub),
      .scrub_taken_o           (scrub_taken),
      .rdat_room_i             (room),
      .hit_read_ready_i        (1'b1),
      .tracker_free_i          (free),
      .tracker_retire_valid_i  (retire_valid),
      .tracker_retire_tracker_i(retire_tracker),
      .tracker_retire_agent_i  (retire_agent),
      .alloc_valid_o           (alloc_valid),
      .alloc_o                 (alloc),
      .pass_valid_o            (pass_valid),
      .pass_o                  (pass)
  );

  // ---------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------

  int unsigned     test_errors;
  int unsigned     tests_passed;
  int unsigned     tests_failed;
  longint unsigned cycle_count;

  function automatic void fail(string what);
    test_errors++;
    if (test_errors <= 10) $display("ERROR cycle %0d: %s", cycle_count, what);
  endfunction

  // Requests that can return data, and the agent whose line they take
  function automatic int line_owner(slice_req_t r);
    if (r.req.opcode inside {OpReadShared, OpReadUnique, OpCleanUnique, OpReadOnce, OpAtomic})
      return int'(r.agent);
    if (r.req.opcode == OpWriteStash) return int'(r.req.stash_target);
    return -1;
  endfunction

  // Agents a request counts for until the data array sees it
  function automatic agent_vec_t line_agents(slice_req_t r);
    agent_vec_t agents;
    agents = '0;
    agents[r.agent] = 1'b1;
    if (r.req.opcode == OpWriteStash) agents[r.req.stash_target] = 1'b1;
    return agents;
  endfunction

  // The port checks: a core ID other than the port's, or an Atomic with a
  // reserved operation (7) or an address not aligned to 4 or 8 bytes
  function automatic logic expect_illegal(slice_req_t r);
    if (int'(r.agent) < 16 && int'(r.req.core_id) != int'(r.agent)) return 1;
    if (r.req.opcode != OpAtomic) return 0;
    if (int'(r.req.atomic_op) == 7) return 1;
    if (r.req.atomic_size == AtomicSize64) return r.req.addr[2:0] != 0;
    return r.req.addr[1:0] != 0;
  endfunction

  function automatic line_addr_t line_of(addr_t addr);
    return addr[AddrW-1:LineOffsetW];
  endfunction

  function automatic int unsigned set_of(line_addr_t line);
    return int'(line >> SliceBits) % SETS;
  endfunction

  // Address of a line in a given set, with the other bits from seed
  function automatic addr_t addr_in_set(int unsigned set, int unsigned seed);
    line_addr_t line;
    line = line_addr_t'(seed) << (SliceBits + SetBits);
    line |= line_addr_t'(set) << SliceBits;
    line |= line_addr_t'(seed % NUM_SLICES);
    return {line, 6'(seed)};
  endfunction

  // ---------------------------------------------------------------------
  // Tracker unit stand-in
  // ---------------------------------------------------------------------

  logic      tr_busy     [ TRACKERS];
  logic      tr_new      [ TRACKERS];
  logic      tr_maint    [ TRACKERS];
  logic      tr_scrub    [ TRACKERS];
  agent_id_t tr_agent    [ TRACKERS];
  int        tr_timer    [ TRACKERS];
  int        retire_queue[        $];
  int        busy_agent  [NumAgents];
  int        held_agent  [NumAgents];
  // Data array stand-in: each agent's room under the response-line cap,
  // from lines held in the queue (set by the tests) and requests that can
  // return data, counted from the second cycle after their pick until they
  // retire
  typedef struct {
    longint     due;
    agent_vec_t agents;
    int         owner;
  } admit_t;

  int          lines                  [NumAgents];
  int          admitted               [NumAgents];
  int          accepted_lines         [NumAgents];
  int          seen_lines             [NumAgents];
  int          room_was               [NumAgents];
  int          tr_owner               [ TRACKERS];
  admit_t      admit_queue            [        $];
  int          hold_min;
  int          hold_max;
  logic        hold_forever;
  logic        hold_agent             [NumAgents];

  // Router stand-in: requests waiting at their ports, each sent only while
  // its agent has an allowance. The slice registers a request at its edge
  // before it counts it, so the stand-in also counts the request it handed
  // over in the cycle before.
  slice_req_t  port_queue             [        $];
  int unsigned sent_without_allowance;
  logic        taken_last;
  slice_req_t  taken_last_req;

  // Passes seen at T1, newest first
  logic        seen_valid             [        5];
  int unsigned seen_set               [        5];

  // Requests accepted and not yet issued, oldest first
  slice_req_t  waiting                [        $];
  longint      waiting_since          [        $];
  txn_id_t     next_txn               [NumAgents];
  longint      max_wait;
  int unsigned issued_new;
  int unsigned issued_track;
  int unsigned issued_maint;
  int unsigned seen_illegal;
  int unsigned issued_order           [        $];
  longint      maint_since;
  longint      maint_max_wait;
  // Steps the arbiter has taken and not yet issued, with the cycle offered
  maint_req_t  maint_taken            [        $];
  longint      maint_taken_at         [        $];
  // Scrub steps: the walk stand-in offers one at a time and holds it until taken
  int unsigned issued_scrub;
  longint      scrub_since;
  longint      scrub_max_wait;
  int          scrub_gap;
  int          scrub_percent;

  // Traffic
  logic        random_mode;
  int unsigned load_percent;
  int unsigned track_percent;
  int unsigned maint_percent;
  slice_req_t  next_req;
  logic        have_req;

  function automatic void clear_tb();
    taken_last = 0;
    for (int t = 0; t < TRACKERS; t++) begin
      tr_busy[t]  = 0;
      tr_new[t]   = 0;
      tr_maint[t] = 0;
      tr_scrub[t] = 0;
      tr_timer[t] = -1;
    end
    for (int a = 0; a < NumAgents; a++) begin
      busy_agent[a] = 0;
      held_agent[a] = 0;
      lines[a] = 0;
      admitted[a] = 0;
      accepted_lines[a] = 0;
      seen_lines[a] = 0;
      room[a] = 4'd8;
      next_txn[a] = '0;
      hold_agent[a] = 0;
    end
    port_queue.delete();
    sent_without_allowance = 0;
    for (int k = 0; k < 5; k++) seen_valid[k] = 0;
    retire_queue.delete();
    waiting.delete();
    waiting_since.delete();
    issued_order.delete();
    max_wait = 0;
    issued_new = 0;
    issued_track = 0;
    issued_maint = 0;
    seen_illegal = 0;
    maint_since = -1;
    maint_max_wait = 0;
    maint_taken.delete();
    maint_taken_at.delete();
    issued_scrub = 0;
    scrub_since = -1;
    scrub_max_wait = 0;
    scrub_gap = -1;
    scrub_valid = 0;
    scrub = '0;
    have_req = 0;
    req_valid = 0;
    req = '0;
    pr_valid = 0;
    pr = '0;
    maint_valid = 0;
    maint = '0;
    retire_valid = 0;
    retire_tracker = '0;
    retire_agent = '0;
    hold_min = 10;
    hold_max = 30;
    hold_forever = 0;
  endfunction

  function automatic int free_count();
    int count;
    count = 0;
    for (int t = 0; t < TRACKERS; t++) if (!tr_busy[t]) count++;
    return count;
  endfunction

  function automatic int scrub_trackers();
    int count;
    count = 0;
    for (int t = 0; t < TRACKERS; t++) if (tr_busy[t] && tr_scrub[t]) count++;
    return count;
  endfunction

  function automatic logic tb_blocked(int unsigned set);
    logic blocked;
    blocked = 0;
    for (int k = 0; k < 4; k++) begin
      if (seen_valid[k] && seen_set[k] == set) blocked = 1;
    end
    if (seen_valid[3] && seen_set[3] % 4 == set % 4) blocked = 1;
    return blocked;
  endfunction

  function automatic slice_req_t make_req(int unsigned agent, addr_t addr, int unsigned cls);
    slice_req_t r;
    r = '0;
    r.agent = agent_id_t'(agent);
    r.req.opcode = opcode_e'($urandom_range(9));
    r.req.addr = addr;
    r.req.core_id = core_id_t'(agent);
    if ($urandom_range(19) == 0) r.req.core_id = core_id_t'($urandom());
    r.req.atomic_op = atomic_op_e'($urandom_range(7));
    r.req.atomic_size = atomic_size_e'($urandom_range(1));
    r.req.cls = class_id_t'(cls);
    r.req.txn_id = next_txn[agent];
    next_txn[agent]++;
    return r;
  endfunction

  // Outputs of one cycle, checked against the requests the testbench made
  task automatic check_outputs(logic pr_was_valid, pass_t pr_was, logic pr_was_taken,
                               logic maint_was_taken, maint_req_t maint_was, logic scrub_was_taken,
                               maint_req_t scrub_was, int free_before, int scrub_before,
                               int limit_was);
    int found;
    int unsigned set;
    if (scrub_was_taken && !(pass_valid && pass.kind == PassMaint && alloc_valid &&
                             alloc.maint_req.kind == MaintScrub)) begin
      fail("scrub step taken but not issued");
    end
    if (!pass_valid) begin
      if (alloc_valid) fail("allocation without a pass");
      return;
    end
    set = int'(pass.set);
    for (int k = 1; k <= 4; k++) begin
      if (seen_valid[k-1] && seen_set[k-1] == set)
        fail($sformatf("set %0d again after %0d", set, k));
    end
    if (seen_valid[3] && seen_set[3] % 4 == set % 4) fail("T1 read meets a T5 write");

    if (pr_was_taken) begin
      issued_track++;
      if (pass !== pr_was) fail("tracker pass changed on its way");
      if (alloc_valid) fail("tracker pass took a tracker");
      return;
    end
    if (!alloc_valid) begin
      fail("new pass without a tracker");
      return;
    end
    if (tr_busy[alloc.tracker]) fail($sformatf("tracker %0d taken twice", alloc.tracker));
    if (pass.tracker != alloc.tracker) fail("pass and allocation name different trackers");
    for (int t = 0; t < int'(alloc.tracker); t++) begin
      if (!tr_busy[t]) fail($sformatf("tracker %0d taken while %0d free", alloc.tracker, t));
    end

    if (pass.kind == PassMaint && alloc.maint_req.kind == MaintScrub) begin
      issued_scrub++;
      if (!scrub_was_taken) fail("scrub pass without a step taken");
      if (!alloc.maint || alloc.maint_req != scrub_was || pass.way != scrub_was.way ||
          pass.maint_kind != MaintScrub || pass.set != set_t'(scrub_was.set % SETS)) begin
        fail("scrub pass wrong");
      end
      if (cycle_count - 1 - scrub_since > scrub_max_wait) begin
        scrub_max_wait = cycle_count - 1 - scrub_since;
      end
      if (free_before < 1) fail("scrub step without a free tracker");
      if (scrub_trackers() >= 2) fail("a third scrub step in trackers");
      tr_maint[alloc.tracker] = 1;
      tr_scrub[alloc.tracker] = 1;
      return;
    end

    if (pass.kind == PassMaint) begin
      issued_maint++;
      if (maint_taken.size() == 0) begin
        fail("maintenance pass without a step");
        return;
      end
      maint_was = maint_taken.pop_front();
      if (cycle_count - 1 - maint_taken_at[0] > maint_max_wait) begin
        maint_max_wait = cycle_count - 1 - maint_taken_at[0];
      end
      void'(maint_taken_at.pop_front());
      if (!alloc.maint || alloc.maint_req != maint_was) fail("maintenance pass wrong");
      if (pass.set != ((maint_was.kind == MaintFlushWay) ? set_t'(maint_was.set % SETS) :
                       set_t'(set_of(
              maint_was.line_addr
          )))) begin
        fail("maintenance set wrong");
      end
      if (free_before < 1) fail("maintenance without a free tracker");
      tr_maint[alloc.tracker] = 1;
      tr_scrub[alloc.tracker] = 0;
      return;
    end

    issued_new++;
    if (alloc.maint || pass.kind != PassLookup) fail("request pass wrong kind");
    // Scrub steps in trackers use up the maintenance reserve first
    if (free_before + scrub_before <= 2) begin
      fail($sformatf(
           "request took one of the last trackers (%0d free, %0d scrub)", free_before, scrub_before
           ));
    end
    found = -1;
    for (int i = 0; i < waiting.size(); i++) begin
      if (waiting[i].agent == alloc.request.agent && waiting[i].req.txn_id == alloc.request.req.txn_id) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      fail("issued a request that was not waiting");
      return;
    end
    if (alloc.request != waiting[found]) fail("request changed in the buffer");
    for (int i = 0; i < found; i++) begin
      if (line_of(waiting[i].req.addr) == line_of(waiting[found].req.addr)) begin
        fail("request overtook an older one for its line");
      end
    end
    if (pass.line_addr != line_of(
            waiting[found].req.addr
        ) || pass.agent != waiting[found].agent || pass.cls != waiting[found].req.cls || pass.opcode
            != waiting[found].req.opcode || pass.txn_id != waiting[found].req.txn_id) begin
      fail("pass fields differ from the request");
    end
    if (int'(pass.set) != set_of(pass.line_addr)) fail("set index wrong");
    if (pass.illegal != expect_illegal(waiting[found])) begin
      fail($sformatf(
           "illegal %b for opcode %s, core %0d from agent %0d, atomic %0d size %0d at %h",
           pass.illegal,
           waiting[found].req.opcode.name(),
           waiting[found].req.core_id,
           waiting[found].agent,
           waiting[found].req.atomic_op,
           waiting[found].req.atomic_size,
           waiting[found].req.addr[2:0]
           ));
    end
    if (pass.illegal) seen_illegal++;
    if (cycle_count - waiting_since[found] > max_wait)
      max_wait = cycle_count - waiting_since[found];
    issued_order.push_back(int'(alloc.request.req.txn_id) + 256 * int'(alloc.request.agent));
    tr_agent[alloc.tracker] = alloc.request.agent;
    tr_maint[alloc.tracker] = 0;
    tr_scrub[alloc.tracker] = 0;
    tr_owner[alloc.tracker] = line_owner(alloc.request);
    admit_queue.push_back('{due: longint'(cycle_count) + 1, agents: line_agents(alloc.request),
                          owner: line_owner(alloc.request)});
    waiting.delete(found);
    waiting_since.delete(found);
  endtask

  // The allowance after a clock edge is the limit less every request taken
  // and not yet retired, counting those taken two cycles before the edge,
  // from 0 up to what the port can show, and less again so that the lines
  // and claims of the agent stay under the response-line cap
  function automatic logic may_send(agent_id_t agent);
    return int'(allowance[agent]) > int'(taken_last && taken_last_req.agent == agent);
  endfunction

  function automatic int expected_allowance(int limit, int agent);
    int left;
    int line_left;
    left = limit - held_agent[agent];
    line_left = room_was[agent] - (accepted_lines[agent] - seen_lines[agent]);
    if (line_left < left) left = line_left;
    if (left < 0) left = 0;
    if (left > int'(AllowanceMax)) left = AllowanceMax;
    return left;
  endfunction

  task automatic check_allowance(int limit_was);
    for (int a = 0; a < NumAgents; a++) begin
      if (int'(allowance[a]) != expected_allowance(limit_was, a)) begin
        fail($sformatf(
             "agent %0d allowance %0d, expected %0d (%0d held, limit %0d)",
             a,
             allowance[a],
             expected_allowance(
                 limit_was, a
             ),
             held_agent[a],
             limit_was
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // One clock cycle
  // ---------------------------------------------------------------------

  task automatic cycle();
    logic pr_was_valid, pr_was_taken, maint_was_taken, scrub_was_taken, must_take;
    pass_t      pr_was;
    maint_req_t maint_was;
    maint_req_t scrub_was;
    int         free_before;
    int         scrub_before;
    int         limit_was;
    int         t;

    // Room of this cycle, from the picks of two cycles ago and the
    // retirements before this cycle
    while (admit_queue.size() != 0 && admit_queue[0].due <= longint'(cycle_count)) begin
      for (int a = 0; a < NumAgents; a++) seen_lines[a] += int'(admit_queue[0].agents[a]);
      if (admit_queue[0].owner >= 0) admitted[admit_queue[0].owner]++;
      void'(admit_queue.pop_front());
    end
    for (int a = 0; a < NumAgents; a++) begin
      int left;
      left = 8 - lines[a] - admitted[a];
      if (left < 0) left = 0;
      room[a] = 4'(left);
      room_was[a] = left;
    end

    // Inputs of this cycle
    retire_valid = 0;
    for (int u = 0; u < TRACKERS; u++) begin
      if (tr_busy[u] && tr_timer[u] > 0) begin
        tr_timer[u]--;
        if (tr_timer[u] == 0) retire_queue.push_back(u);
      end
    end
    if (retire_queue.size() != 0) begin
      t = retire_queue.pop_front();
      tr_busy[t] = 0;
      retire_valid = 1;
      retire_tracker = tracker_id_t'(t);
      retire_agent = tr_maint[t] ? agent_id_t'($urandom_range(NumAgents - 1)) : tr_agent[t];
      if (!tr_maint[t]) begin
        busy_agent[tr_agent[t]]--;
        held_agent[tr_agent[t]]--;
        if (tr_owner[t] >= 0) admitted[tr_owner[t]]--;
      end
    end
    // A tracker taken shows busy from the cycle after alloc_valid_o
    for (int u = 0; u < TRACKERS; u++) begin
      free[u]   = !tr_busy[u] || tr_new[u];
      tr_new[u] = 0;
    end

    if (random_mode) begin
      if (!have_req && $urandom_range(99) < load_percent) begin
        next_req = make_req(
            $urandom_range(
                NumAgents - 1
            ),
            {$urandom(), $urandom()} & {AddrW{1'b1}},
            $urandom_range(
                15)
        );
        have_req = 1;
      end
      if (!pr_valid && $urandom_range(99) < track_percent) begin
        pr = '0;
        pr.kind = $urandom_range(1) ? PassComplete : PassLookup;
        pr.tracker = tracker_id_t'($urandom_range(TRACKERS - 1));
        pr.line_addr = {$urandom(), $urandom()};
        pr.set = set_t'($urandom_range(SETS - 1));
        pr.way = way_t'($urandom_range(15));
        pr_valid = 1;
      end
      if (!maint_valid && $urandom_range(999) < maint_percent) begin
        maint.kind = maint_kind_e'($urandom_range(2));
        maint.set = 11'($urandom_range(SETS - 1));
        maint.way = way_t'($urandom_range(15));
        maint.line_addr = {$urandom(), $urandom()};
        maint_valid = 1;
        maint_since = cycle_count;
      end
    end
    if (!scrub_valid && scrub_gap > 0) begin
      scrub_gap--;
    end else if (!scrub_valid && (scrub_gap == 0 || $urandom_range(999) < scrub_percent)) begin
      scrub.kind = MaintScrub;
      scrub.set = 11'($urandom_range(SETS - 1));
      scrub.way = way_t'($urandom_range(15));
      scrub.line_addr = '0;
      scrub_valid = 1;
      scrub_since = cycle_count;
    end
    if (!have_req) begin
      for (int i = 0; i < port_queue.size(); i++) begin
        if (may_send(port_queue[i].agent)) begin
          next_req = port_queue[i];
          have_req = 1;
          port_queue.delete(i);
          break;
        end
      end
    end
    req_valid = have_req && may_send(next_req.agent);
    req = next_req;

    #1;
    // Independent view of what stage A may and must do
    pr_was_valid = pr_valid;
    pr_was = pr;
    maint_was = maint;
    must_take = init_done && pr_valid && !tb_blocked(int'(pr.set));
    if (pr_ready !== must_take)
      fail($sformatf("tracker pass ready %b, expected %b", pr_ready, must_take));
    if (!init_done && (req_ready || maint_ready || pr_ready)) fail("ready before init");
    pr_was_taken = pr_valid && pr_ready;
    // The ready comes from a flop: it cannot depend on this cycle's valid
    if (maint_ready !== (init_done && !dut.maint_held_q))
      fail("maintenance ready not from its register");
    maint_was_taken = maint_valid && maint_ready;
    scrub_was = scrub;
    scrub_was_taken = scrub_taken;
    if (scrub_taken && !scrub_valid) fail("scrub step taken while none was offered");
    if (maint_was_taken) begin
      maint_taken.push_back(maint);
      maint_taken_at.push_back(maint_since);
    end
    free_before = free_count();
    scrub_before = scrub_trackers();
    limit_was = int'(cfg.agent_tracker_limit);
    if (taken_last) begin
      waiting.push_back(taken_last_req);
      waiting_since.push_back(cycle_count);
      held_agent[taken_last_req.agent]++;
      for (int a = 0; a < NumAgents; a++) begin
        accepted_lines[a] += int'(line_agents(taken_last_req) [a]);
      end
    end
    taken_last = req_valid && req_ready;
    taken_last_req = req;
    if (taken_last) have_req = 0;


    @(posedge clk);
    #1;
    cycle_count++;
    if (pr_was_taken) pr_valid = 0;
    if (maint_was_taken) maint_valid = 0;
    if (scrub_was_taken) scrub_valid = 0;
    check_outputs(pr_was_valid, pr_was, pr_was_taken, maint_was_taken, maint_was, scrub_was_taken,
                  scrub_was, free_before, scrub_before, limit_was);
    check_allowance(limit_was);
    if (alloc_valid && pass_valid && !tr_busy[alloc.tracker]) begin
      tr_busy[alloc.tracker] = 1;
      tr_new[alloc.tracker] = 1;
      tr_timer[alloc.tracker] = (hold_forever || !alloc.maint && hold_agent[alloc.request.agent]) ?
          -1 : int'($urandom_range(hold_max, hold_min));
      if (!alloc.maint) busy_agent[alloc.request.agent]++;
    end
    for (int k = 4; k > 0; k--) begin
      seen_valid[k] = seen_valid[k-1];
      seen_set[k]   = seen_set[k-1];
    end
    seen_valid[0] = pass_valid;
    seen_set[0]   = int'(pass.set);
  endtask

  task automatic run(int n);
    repeat (n) cycle();
  endtask

  task automatic reset_all(bit init = 1'b1);
    rst_n = 0;
    init_done_next = 0;
    clear_tb();
    for (int u = 0; u < TRACKERS; u++) free[u] = 1;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1;
    run(2);
    init_done_next = init;
    run(1);
  endtask

  task automatic begin_test(bit init = 1'b1);
    test_errors = 0;
    random_mode = 0;
    cfg = '0;
    cfg.agent_tracker_limit = 6'd16;
    reset_all(init);
  endtask

  task automatic end_test(string name);
    if (test_errors == 0) begin
      tests_passed++;
      $display("TEST %s PASS", name);
    end else begin
      tests_failed++;
      $display("TEST %s FAIL (%0d errors)", name, test_errors);
    end
  endtask

  task automatic send(slice_req_t r);
    next_req = r;
    have_req = 1;
    while (have_req) cycle();
  endtask

  // Keeps all but n trackers busy until release_trackers
  task automatic hold_trackers(int n);
    int left;
    left = free_count() - n;
    for (int t = TRACKERS - 1; t >= 0 && left > 0; t--) begin
      if (!tr_busy[t]) begin
        tr_busy[t]  = 1;
        tr_maint[t] = 1;
        tr_scrub[t] = 0;
        tr_timer[t] = -1;
        left--;
      end
    end
    // The arbiter counts free trackers a cycle late
    run(2);
  endtask

  task automatic release_trackers();
    for (int t = 0; t < TRACKERS; t++) begin
      if (tr_busy[t] && tr_maint[t] && tr_timer[t] < 0) tr_timer[t] = 1;
    end
  endtask

  function automatic int tag(slice_req_t r);
    return int'(r.req.txn_id) + 256 * int'(r.agent);
  endfunction

  task automatic expect_order(int expected[$], string what);
    if (issued_order.size() != expected.size()) begin
      fail($sformatf("%s: %0d issued, expected %0d", what, issued_order.size(), expected.size()));
      return;
    end
    foreach (expected[i]) begin
      if (issued_order[i] != expected[i]) begin
        fail($sformatf("%s: order %p, expected %p", what, issued_order, expected));
        return;
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------

  task automatic test_init_and_bypass();
    slice_req_t r;
    begin_test(1'b0);
    run(3);
    if (req_ready) fail("ready before init");
    init_done_next = 1;
    cycle();
    // The ready is registered, so it rises in the cycle after init
    if (!init_done || req_ready) fail("ready with the init flag");
    cycle();
    if (!req_ready) fail("no ready in the cycle after init");
    r = make_req(3, addr_in_set(9, 77), 4);
    next_req = r;
    have_req = 1;
    cycle();
    if (have_req) fail("request not accepted");
    // A cycle in the edge register, then the bypass into T1
    if (pass_valid) fail("pass before the request left the edge register");
    cycle();
    if (!pass_valid || pass.txn_id != r.req.txn_id || pass.agent != 3)
      fail("no pass two cycles after the handshake");
    run(4);
    end_test("init_and_bypass");
  endtask

  // One request forms the first batch; the three behind it go round robin
  // over agents, starting after the first one's agent
  task automatic test_agent_round_robin();
    slice_req_t a, b, c, d;
    int expected[$];
    begin_test();
    hold_trackers(2);
    a = make_req(3, addr_in_set(100, 1), 0);
    b = make_req(1, addr_in_set(101, 2), 0);
    c = make_req(3, addr_in_set(103, 3), 0);
    d = make_req(2, addr_in_set(102, 4), 0);
    send(a);
    send(b);
    send(c);
    send(d);
    run(2);
    if (issued_new != 0) fail("request issued with only two trackers free");
    release_trackers();
    run(20);
    expected = '{tag(a), tag(b), tag(d), tag(c)};
    expect_order(expected, "agents");
    end_test("agent_round_robin");
  endtask

  task automatic test_class_round_robin();
    slice_req_t x, e1, e2, e3;
    int expected[$];
    begin_test();
    hold_trackers(2);
    x  = make_req(0, addr_in_set(200, 1), 0);
    e1 = make_req(4, addr_in_set(201, 2), 9);
    e2 = make_req(4, addr_in_set(202, 3), 2);
    e3 = make_req(4, addr_in_set(203, 4), 9);
    send(x);
    send(e1);
    send(e2);
    send(e3);
    release_trackers();
    run(20);
    expected = '{tag(x), tag(e2), tag(e1), tag(e3)};
    expect_order(expected, "classes");
    end_test("class_round_robin");
  endtask

  // The younger request for a line would win the round robin, but waits
  task automatic test_same_line();
    slice_req_t x, p, q;
    int expected[$];
    addr_t line_addr;
    begin_test();
    hold_trackers(2);
    line_addr = addr_in_set(300, 5);
    x = make_req(9, addr_in_set(301, 6), 0);
    p = make_req(5, line_addr, 0);
    q = make_req(2, line_addr ^ 46'h1f, 0);
    send(x);
    send(p);
    send(q);
    release_trackers();
    run(24);
    expected = '{tag(x), tag(p), tag(q)};
    expect_order(expected, "same line");
    end_test("same_line_order");
  endtask

  // Requests of an agent at its limit stay at its port, and another agent's
  // request passes them
  task automatic test_agent_limit();
    slice_req_t r1, r2, r3, s1;
    int expected[$];
    begin_test();
    cfg.agent_tracker_limit = 6'd2;
    hold_forever = 1;
    r1 = make_req(5, addr_in_set(400, 1), 0);
    r2 = make_req(5, addr_in_set(401, 2), 0);
    r3 = make_req(5, addr_in_set(402, 3), 0);
    s1 = make_req(6, addr_in_set(403, 4), 0);
    port_queue = '{r1, r2, r3, s1};
    run(10);
    expected = '{tag(r1), tag(r2), tag(s1)};
    expect_order(expected, "limit");
    if (held_agent[5] != 2) fail($sformatf("agent 5 has %0d requests in the slice", held_agent[5]));
    // One of agent 5's trackers retires
    for (int t = 0; t < TRACKERS; t++) begin
      if (tr_busy[t] && tr_agent[t] == 5) begin
        tr_timer[t] = 1;
        break;
      end
    end
    run(8);
    expected.push_back(tag(r3));
    expect_order(expected, "limit after a retire");
    end_test("agent_limit");
  endtask

  // An agent holding all its trackers (its CompAcks withheld) keeps sending:
  // none of those requests enters the buffer, and the other agents' requests
  // all pass within a short wait
  task automatic test_limit_keeps_buffer_free();
    slice_req_t r;
    int others;
    begin_test();
    cfg.agent_tracker_limit = 6'd8;
    hold_agent[3] = 1;
    for (int k = 0; k < 8; k++) port_queue.push_back(make_req(3, addr_in_set(700 + k, k), 0));
    run(30);
    if (held_agent[3] != 8 || busy_agent[3] != 8) fail("agent 3 did not reach its limit");
    for (int k = 0; k < 12; k++) port_queue.push_back(make_req(3, addr_in_set(720 + k, k), 0));
    others = 0;
    for (int k = 0; k < 24; k++) begin
      r = make_req(1 + k % 2, addr_in_set(760 + k, 40 + k), k % 16);
      port_queue.push_back(r);
      others++;
    end
    max_wait = 0;
    run(80);
    if (held_agent[3] != 8) fail($sformatf("agent 3 has %0d requests in the slice", held_agent[3]));
    if (issued_new != 8 + others)
      fail($sformatf("%0d of %0d other requests issued", issued_new - 8, others));
    if (max_wait > 8) fail($sformatf("another agent waited %0d cycles", max_wait));
    if (allowance[3] != 0) fail("agent at its limit shows an allowance");
    end_test("limit_keeps_buffer_free");
  endtask

  // The limit is lowered while the buffer is full of one agent's requests:
  // they were admitted, so they take trackers as these come free, and the
  // other agents get in behind them. The agent gets no allowance until it is
  // below the new limit.
  task automatic test_lowered_limit();
    int others;
    begin_test();
    cfg.agent_tracker_limit = 6'd24;
    hold_agent[3] = 1;
    // Writebacks, so the response-line cap leaves the agent the whole buffer
    for (int k = 0; k < 10; k++) begin
      port_queue.push_back(make_req(3, addr_in_set(800 + k, k), 0));
      port_queue[$].req.opcode = OpWriteBackDirty;
    end
    run(14);
    if (busy_agent[3] != 10) fail($sformatf("agent 3 holds %0d trackers, not ten", busy_agent[3]));
    hold_trackers(2);
    for (int k = 0; k < 8; k++) begin
      port_queue.push_back(make_req(3, addr_in_set(810 + k, k), 0));
      port_queue[$].req.opcode = OpWriteBackDirty;
    end
    run(16);
    if (req_ready) fail("buffer not full");
    cfg.agent_tracker_limit = 6'd2;
    others = 0;
    for (int k = 0; k < 6; k++) begin
      port_queue.push_back(make_req(4 + k % 2, addr_in_set(830 + k, 50 + k), 0));
      others++;
    end
    run(4);
    release_trackers();
    run(60);
    if (issued_new != 18 + others)
      fail($sformatf("%0d of %0d requests issued", issued_new, 18 + others));
    if (busy_agent[3] != 18) fail($sformatf("agent 3 holds %0d trackers", busy_agent[3]));
    if (allowance[3] != 0) fail("allowance above a lowered limit");
    end_test("lowered_limit");
  endtask

  // Reads are admitted only while the agent's response lines and its reads
  // in the slice stay under the cap, and writes are held back with them
  task automatic test_line_cap();
    int issued_before;
    begin_test();
    hold_agent[2] = 1;
    lines[2] = 5;
    run(2);
    if (allowance[2] != 3)
      fail($sformatf("allowance %0d with five lines, 3 expected", allowance[2]));
    for (int k = 0; k < 6; k++) begin
      port_queue.push_back(make_req(2, addr_in_set(900 + k, k), 0));
      port_queue[$].req.opcode = OpReadOnce;
    end
    port_queue.push_back(make_req(2, addr_in_set(910, 9), 0));
    port_queue[$].req.opcode = OpWriteBackDirty;
    run(20);
    if (held_agent[2] != 3 || admitted[2] != 3) begin
      fail($sformatf("%0d requests and %0d reads admitted, 3 expected", held_agent[2], admitted[2]
           ));
    end
    if (allowance[2] != 0) fail("allowance at the cap");

    // Two lines leave the queue
    issued_before = issued_new;
    lines[2] = 3;
    run(20);
    if (admitted[2] != 5 || issued_new != issued_before + 2) begin
      fail($sformatf("%0d reads after two lines left, 5 expected", admitted[2]));
    end

    // The reads retire and the write gets in
    for (int t = 0; t < TRACKERS; t++) begin
      if (tr_busy[t] && !tr_maint[t] && tr_agent[t] == 2) tr_timer[t] = 1;
    end
    run(20);
    if (held_agent[2] != 2 || admitted[2] != 1) begin
      fail($sformatf(
           "after the retirements %0d held, %0d reads, 2 and 1 expected", held_agent[2], admitted[2]
           ));
    end
    end_test("line_cap");
  endtask

  // The allowance counts buffered requests as well as busy trackers, is
  // capped, and stays at zero when the limit drops below what is held
  task automatic test_allowance();
    test_line_cap();
    slice_req_t r[5];
    begin_test();
    cfg.agent_tracker_limit = 6'd5;
    run(2);
    if (allowance[7] != 5 || allowance[8] != 5) fail("allowance not at the limit when idle");
    hold_trackers(2);
    for (int k = 0; k < 3; k++) begin
      r[k] = make_req(7, addr_in_set(600 + k, k), 0);
      send(r[k]);
    end
    run(1);
    if (issued_new != 0) fail("request issued with only two trackers free");
    if (allowance[7] != 2)
      fail($sformatf("allowance %0d with three buffered, 2 expected", allowance[7]));
    if (allowance[8] != 5) fail("another agent's allowance changed");
    hold_forever = 1;
    release_trackers();
    // The stand-in retires one tracker a cycle
    run(TRACKERS + 4);
    if (issued_new != 3) fail($sformatf("%0d of 3 requests issued", issued_new));
    if (allowance[7] != 2) fail("allowance changed when buffered requests took trackers");

    // Limit below what is held, then above the cap
    cfg.agent_tracker_limit = 6'd2;
    run(2);
    if (allowance[7] != 0)
      fail($sformatf("allowance %0d over the limit, 0 expected", allowance[7]));
    cfg.agent_tracker_limit = 6'd20;
    run(2);
    if (allowance[7] != AllowanceMax || allowance[8] != AllowanceMax) fail("allowance not capped");

    // A retirement gives one back
    cfg.agent_tracker_limit = 6'd5;
    run(1);
    for (int t = 0; t < TRACKERS; t++) begin
      if (tr_busy[t] && !tr_maint[t] && tr_agent[t] == 7) begin
        tr_timer[t] = 1;
        break;
      end
    end
    run(3);
    if (allowance[7] != 3)
      fail($sformatf("allowance %0d after a retirement, 3 expected", allowance[7]));
    end_test("allowance");
  endtask

  // With two trackers free a request waits and maintenance still goes
  task automatic test_reserve();
    slice_req_t r;
    begin_test();
    hold_trackers(2);
    r = make_req(1, addr_in_set(500, 1), 0);
    send(r);
    maint = '{kind: MaintFlushWay, set: 11'(501 % SETS), way: 4'd3, line_addr: '0};
    maint_valid = 1;
    maint_since = cycle_count;
    run(6);
    if (issued_maint != 1 || issued_new != 0) fail("reserve not kept for maintenance");
    release_trackers();
    run(6);
    if (issued_new != 1) fail("request did not go once trackers were free");
    end_test("maintenance_reserve");
  endtask

  // A tracker pass beats a new request; maintenance waits behind a stream of
  // requests for at most MaintPatience cycles
  task automatic test_priority();
    begin_test();
    random_mode   = 1;
    load_percent  = 100;
    track_percent = 0;
    maint_percent = 0;
    run(20);
    pr = '0;
    pr.kind = PassComplete;
    pr.set = set_t'(77);
    pr_valid = 1;
    run(8);
    if (issued_track != 1) fail("tracker pass not taken");
    maint = '{kind: MaintCleanShared, set: '0, way: '0, line_addr: 40'h12345};
    maint_valid = 1;
    maint_since = cycle_count;
    run(30);
    if (issued_maint != 1) fail("maintenance starved");
    if (maint_max_wait > MaintPatience + 6)
      fail($sformatf("maintenance waited %0d", maint_max_wait));
    random_mode = 0;
    run(40);
    end_test("priority");
  endtask

  // Scrub steps: at most two in trackers, taken soon on an idle slice, in
  // turn with flush steps, after at most ScrubPatience cycles behind a stream
  // of requests, and never without a free tracker
  task automatic test_scrub();
    begin_test();
    hold_min  = 4;
    hold_max  = 8;
    scrub_gap = 0;
    run(80);
    if (issued_scrub < 12) fail($sformatf("%0d scrub steps on an idle slice", issued_scrub));
    if (scrub_max_wait > hold_max + 6) begin
      fail($sformatf("idle scrub step waited %0d", scrub_max_wait));
    end

    issued_scrub   = 0;
    issued_maint   = 0;
    scrub_max_wait = 0;
    maint_max_wait = 0;
    for (int i = 0; i < 40; i++) begin
      if (!maint_valid) begin
        maint = '{
            kind: MaintFlushWay,
            set: 11'($urandom_range(SETS - 1)),
            way: 4'd1,
            line_addr: '0
        };
        maint_valid = 1;
        maint_since = cycle_count;
      end
      cycle();
    end
    if (issued_scrub < 6 || issued_maint < 10 || scrub_max_wait > hold_max + 6 ||
        maint_max_wait > 8) begin
      fail($sformatf(
           "flush and scrub not in turn: %0d and %0d issued, waits up to %0d and %0d",
           issued_maint,
           issued_scrub,
           maint_max_wait,
           scrub_max_wait
           ));
    end

    scrub_gap = -1;
    hold_min  = 10;
    hold_max  = 30;
    run(10);
    random_mode   = 1;
    load_percent  = 100;
    track_percent = 0;
    maint_percent = 0;
    run(20);
    issued_scrub   = 0;
    issued_new     = 0;
    scrub_max_wait = 0;
    scrub_gap      = 0;
    run(400);
    if (issued_scrub < 400 / (ScrubPatience + 10)) begin
      fail($sformatf("%0d scrub steps beside full traffic", issued_scrub));
    end
    if (scrub_max_wait > ScrubPatience + 6) begin
      fail($sformatf("scrub step waited %0d", scrub_max_wait));
    end
    if (issued_new < 300) fail($sformatf("requests held back by the scrub: %0d", issued_new));
    scrub_gap   = -1;
    random_mode = 0;
    run(40);

    issued_scrub = 0;
    hold_trackers(0);
    scrub_gap = 0;
    run(20);
    if (issued_scrub != 0) fail("scrub step without a free tracker");
    release_trackers();
    run(10);
    if (issued_scrub == 0) fail("scrub step not taken once a tracker was free");
    scrub_gap = -1;
    for (int guard = 0; guard < 200 && scrub_trackers() != 0; guard++) cycle();
    run(4);

    // Two scrub steps in trackers use up the maintenance reserve, so a
    // request may then take one of the last two free trackers
    issued_scrub = 0;
    issued_new   = 0;
    hold_trackers(4);
    hold_forever = 1;
    scrub_gap = 0;
    run(10);
    scrub_gap = -1;
    hold_forever = 0;
    if (issued_scrub != 2) fail($sformatf("%0d scrub steps with four trackers free", issued_scrub));
    send(make_req(3, addr_in_set(40, 7), 0));
    run(6);
    if (issued_new != 1) fail("request held back by a reserve the scrub steps already use");
    release_trackers();
    run(40);
    end_test("scrub");
  endtask

  // ---------------------------------------------------------------------
  // Random traffic and the pass rate
  // ---------------------------------------------------------------------

  task automatic test_random(int cycles);
    longint start;
    int unsigned new_start;
    real rate;
    begin_test();
    random_mode = 1;
    load_percent = 100;
    track_percent = 0;
    maint_percent = 0;
    hold_min = 8;
    hold_max = 24;
    run(200);
    start = cycle_count;
    new_start = issued_new;
    run(cycles);
    rate = real'(issued_new - new_start) / real'(cycle_count - start);
    $display("  uniform random requests: %0.3f passes a cycle, longest wait %0d cycles", rate,
             max_wait);
    if (rate < 0.9) fail($sformatf("pass rate %0.3f below 0.9", rate));

    // Everything mixed, a tight agent limit, response lines held by the
    // agents and a reset in mid-traffic
    cfg.agent_tracker_limit = 6'($urandom_range(16, 1));
    track_percent = 20;
    maint_percent = 50;
    scrub_percent = 50;
    hold_min = 5;
    hold_max = 120;
    for (int part = 0; part < 10; part++) begin
      for (int a = 0; a < NumAgents; a++) lines[a] = $urandom_range(9);
      run(cycles / 20);
    end
    reset_all();
    random_mode = 1;
    run(cycles / 2);
    random_mode = 0;
    for (
        int guard = 0;
        guard < 4000 && (waiting.size() != 0 || have_req || pr_valid || maint_valid || scrub_valid);
        guard++
    ) begin
      cycle();
    end
    if (waiting.size() != 0) fail($sformatf("%0d requests never issued", waiting.size()));
    if (pr_valid) fail("tracker pass never issued");
    if (maint_valid) fail("maintenance never issued");
    if (scrub_valid) fail("scrub step never issued");
    $display(
        "  mixed: %0d requests (%0d refused by the port checks), %0d tracker passes, %0d maintenance, %0d scrub, longest wait %0d",
        issued_new, seen_illegal, issued_track, issued_maint, issued_scrub, max_wait);
    if (issued_scrub == 0) fail("no scrub step in the mix");
    if (seen_illegal == 0) fail("no request failed the port checks");
    end_test("random");
  endtask

  initial begin
    string which;
    int cycles;
    tests_passed = 0;
    tests_failed = 0;
    cycle_count = 0;
    scrub_percent = 0;
    cfg = '0;
    cfg.agent_tracker_limit = 6'd16;
    clear_tb();
    if (!$value$plusargs("test=%s", which)) which = "all";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 10000;
    if (which == "all" || which == "directed") begin
      test_init_and_bypass();
      test_agent_round_robin();
      test_class_round_robin();
      test_same_line();
      test_agent_limit();
      test_limit_keeps_buffer_free();
      test_lowered_limit();
      test_allowance();
      test_reserve();
      test_priority();
      test_scrub();
    end
    if (which == "all" || which == "random") begin
      test_random(cycles);
    end
    $display("slice arbiter: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $error("slice arbiter tests failed");
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(10 * 200000);
    $error("watchdog: simulation did not finish");
    $finish;
  end

endmodule
