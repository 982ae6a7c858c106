// Snoop engine alone: per-core snoop fairness under SNP backpressure, the snoop timeout that
// starts when the core takes the snoop, and the stash answer wait that starts again when the
// target takes the SnpStash

module tb_snoop;
  import smn_pkg::*;
  import smn_slice_pkg::*;

  parameter int unsigned TRACKERS = 8;
  parameter int unsigned BUSY_CYCLES = 3000;

  localparam int unsigned SliceIndex = 3;
  localparam int unsigned Core = 5;
  localparam int unsigned TimerCore = 2;
  localparam int unsigned TimerSlot = TRACKERS / 2;
  localparam int unsigned Timeout = 40;
  localparam longint MaxCycles = 200000;

  // ---------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------

  logic clk;
  logic rst_n;

  slice_cfg_t cfg;
  logic request_valid;
  snoop_request_t request;
  logic request_ready;
  logic done_valid;
  snoop_done_t done;
  core_vec_t snp_pending;
  grant_t snp_grant;
  logic snp_valid;
  slice_snp_t snp;
  logic srsp_valid;
  slice_srsp_t srsp;
  logic wdat_valid;
  slice_wdat_t wdat;
  logic linebuf_write_valid;
  linebuf_write_t linebuf_write;
  logic wb_data_valid;
  wb_data_t wb_data;
  error_event_t error_event;
  taken_t [NumCores-1:0] snp_taken;
  core_vec_t [TRACKERS-1:0] owed_cores;
  logic late_accept_valid;
  tracker_id_t late_accept_tracker;

  smn_snoop_engine #(
    .TRACKERS   (TRACKERS),
    .SLICE_INDEX(SliceIndex)
  ) u_dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .cfg_i                (cfg),
    .request_valid_i      (request_valid),
    .request_i            (request),
    .request_ready_o      (request_ready),
    .done_valid_o         (done_valid),
    .done_o               (done),
    .snp_pending_o        (snp_pending),
    .snp_grant_i          (snp_grant),
    .snp_valid_o          (snp_valid),
    .snp_o                (snp),
    .srsp_valid_i         (srsp_valid),
    .srsp_i               (srsp),
    .wdat_valid_i         (wdat_valid),
    .wdat_i               (wdat),
    .linebuf_write_valid_o(linebuf_write_valid),
    .linebuf_write_o      (linebuf_write),
    .wb_data_valid_o      (wb_data_valid),
    .wb_data_o            (wb_data),
    .snp_taken_i          (snp_taken),
    .owed_cores_o         (owed_cores),
    .late_accept_valid_o  (late_accept_valid),
    .late_accept_tracker_o(late_accept_tracker),
    .error_event_o        (error_event)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------

  longint cycle;
  int unsigned errors;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("[%0d] ERROR %s", cycle, message);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $display("[%0d] ERROR watchdog expired", cycle);
      $finish;
    end
  end

  typedef enum {
    SlotIdle,
    SlotQueued,
    SlotSent,
    SlotAnswered
  } slot_state_e;

  slot_state_e state[TRACKERS];
  longint queued_at[TRACKERS];
  int unsigned passed_by[TRACKERS];
  int unsigned worst_passed;
  int unsigned snoops_sent;
  int unsigned timeouts_seen;
  longint last_timeout_at;
  int unsigned dones_seen;
  snoop_done_t last_done;

  int unsigned idle_queue[$];
  int unsigned answer_queue[$];
  longint answer_due[$];

  function automatic snoop_request_t make_request(int unsigned tracker, int unsigned core);
    snoop_request_t r;
    r = '0;
    r.tracker = tracker_id_t'(tracker);
    r.kind = SnpInvalidate;
    r.line_addr = line_addr_t'($urandom());
    r.cores = core_vec_t'(1) << core;
    r.sink = SinkDrop;
    r.opcode = OpReadShared;
    return r;
  endfunction

  function automatic slice_srsp_t make_answer(int unsigned tracker, int unsigned core);
    slice_srsp_t a;
    a = '0;
    a.srsp.kind = SrspSnoop;
    a.srsp.slice = slice_id_t'(SliceIndex);
    a.srsp.handle = '{snoop: 1'b1, tracker: tracker_id_t'(tracker)};
    a.srsp.state = PrivI;
    a.srsp.data_follows = 1'b0;
    a.core = core_id_t'(core);
    return a;
  endfunction

  // Outputs registered at the last edge, seen before this cycle's inputs
  task automatic observe(int unsigned core, int unsigned answer_delay);
    if (snp_valid) begin
      int unsigned t;
      t = int'(snp.snp.handle.tracker);
      snoops_sent++;
      if (snp.core != core_id_t'(core)) fail($sformatf("snoop to core %0d, expected %0d", snp.core, core));
      if (!snp.snp.handle.snoop || t >= TRACKERS || state[t] != SlotQueued) begin
        fail($sformatf("snoop %p names no queued tracker", snp.snp.handle));
      end else begin
        state[t] = SlotSent;
        answer_queue.push_back(t);
        answer_due.push_back(cycle + longint'(answer_delay));
      end

      // A snoop queued at cycle k can be picked from cycle k + 1 and is seen
      // on SNP one cycle after its pick
      for (int unsigned other = 0; other < TRACKERS; other++) begin
        if (other != t && state[other] == SlotQueued && cycle >= queued_at[other] + 2) begin
          passed_by[other]++;
          if (passed_by[other] > worst_passed) worst_passed = passed_by[other];
          if (passed_by[other] > 8 * ((TRACKERS + 7) / 8)) begin
            fail($sformatf("tracker %0d passed over by %0d snoops to core %0d", other,
                           passed_by[other], core));
          end
        end
      end
    end

    if (done_valid) begin
      int unsigned t;
      t = int'(done.tracker);
      dones_seen++;
      last_done = done;
      if (t >= TRACKERS || state[t] == SlotIdle) begin
        fail($sformatf("done for idle tracker %0d", t));
      end else begin
        state[t] = SlotIdle;
        idle_queue.push_back(t);
      end
    end

    // No snoop data is sent, so no sink may be written
    if (linebuf_write_valid || wb_data_valid) fail("sink written without snoop data");

    if (error_event.valid) begin
      if (error_event.kind == EvTimeout) begin
        timeouts_seen++;
        last_timeout_at = cycle;
      end else begin
        fail($sformatf("unexpected error record %p", error_event));
      end
    end
  endtask

  // The request for the head of the idle queue, and the answer that is due
  task automatic drive(bit new_requests, int unsigned core, bit grant_on);
    request_valid = 1'b0;
    request = '0;
    if (new_requests && idle_queue.size() != 0) begin
      request_valid = 1'b1;
      request = make_request(idle_queue[0], core);
    end

    srsp_valid = 1'b0;
    srsp = '0;
    if (answer_queue.size() != 0 && answer_due[0] <= cycle) begin
      srsp_valid = 1'b1;
      srsp = make_answer(answer_queue[0], core);
      state[answer_queue[0]] = SlotAnswered;
      void'(answer_queue.pop_front());
      void'(answer_due.pop_front());
    end

    // Like the router, never grant the core in two cycles in a row
    if (grant_on && snp_pending[core] && !snp_grant.valid) begin
      snp_grant = '{valid: 1'b1, agent: agent_id_t'(core)};
    end else begin
      snp_grant = '0;
    end

    #1;
    if (request_valid) begin
      if (!request_ready) begin
        fail($sformatf("idle tracker %0d refused a snoop request", idle_queue[0]));
      end else begin
        state[idle_queue[0]] = SlotQueued;
        queued_at[idle_queue[0]] = cycle;
        passed_by[idle_queue[0]] = 0;
        void'(idle_queue.pop_front());
      end
    end
  endtask

  task automatic settle(int unsigned core);
    int unsigned guard;
    guard = 0;
    while ((idle_queue.size() != TRACKERS || answer_queue.size() != 0) && guard < 2000) begin
      @(negedge clk);
      observe(core, 1);
      drive(0, core, 1);
      guard++;
    end
    if (guard == 2000) fail("snoops still running after the traffic stopped");
    @(negedge clk);
    observe(core, 1);
    drive(0, core, 0);
  endtask

  // ---------------------------------------------------------------------
  // Fairness
  // ---------------------------------------------------------------------

  // Every tracker snoops one core and asks again as soon as it is done, while
  // the core is granted at most one cycle in three. A snoop may wait for at
  // most 8 * ceil(TRACKERS / 8) others to that core.
  task automatic fairness();
    for (longint n = 0; n < longint'(BUSY_CYCLES); n++) begin
      @(negedge clk);
      observe(Core, 1 + $urandom_range(0, 2));
      drive(1, Core, (n % 3 == 0) || ($urandom_range(0, 7) == 0));
    end
    settle(Core);
    if (timeouts_seen != 0) fail("timeout logged with the timeout off");
    if (snoops_sent < BUSY_CYCLES / 4) fail($sformatf("only %0d snoops sent", snoops_sent));
  endtask

  // ---------------------------------------------------------------------
  // Timeout
  // ---------------------------------------------------------------------

  // One snoop on an idle slot. The core takes it take_delay cycles after it
  // leaves the slice and answers delay cycles after it took it, never when
  // delay is negative.
  task automatic timed_snoop(int unsigned take_delay, int delay, output longint taken,
                             output bit timed_out);
    longint queued;
    longint sent;
    longint limit;
    int unsigned dones_before;
    int unsigned timeouts_before;

    dones_before = dones_seen;
    timeouts_before = timeouts_seen;
    idle_queue.delete();
    idle_queue.push_back(TimerSlot);
    for (int unsigned t = 0; t < TRACKERS; t++) if (t != TimerSlot) idle_queue.push_back(t);

    @(negedge clk);
    observe(TimerCore, 0);
    drive(1, TimerCore, 0);
    queued = cycle;
    if (state[TimerSlot] != SlotQueued) fail("timer slot did not take its snoop");

    sent = -1;
    taken = -1;
    limit = queued + longint'(take_delay + Timeout) + 30;
    while (dones_seen == dones_before && cycle < limit) begin
      @(negedge clk);
      snp_taken = '0;
      observe(TimerCore, 0);
      if (sent < 0 && state[TimerSlot] == SlotSent) sent = cycle;
      if (sent >= 0 && taken < 0 && cycle == sent + longint'(take_delay)) begin
        snp_taken[TimerCore] = '{valid: 1'b1, tracker: tracker_id_t'(TimerSlot)};
        taken = cycle;
      end
      if (answer_queue.size() != 0) begin
        answer_due[0] = (delay >= 0 && taken >= 0) ? taken + longint'(delay) : MaxCycles;
      end
      if (delay < 0) begin
        answer_queue.delete();
        answer_due.delete();
      end
      drive(0, TimerCore, 1);
      if (taken < 0 && done_valid) fail($sformatf("snoop queued at %0d done before its take", queued));
    end
    snp_taken = '0;
    if (dones_seen == dones_before) fail($sformatf("snoop queued at %0d never done", queued));

    // Drain a record that trails the done
    repeat (4) begin
      @(negedge clk);
      observe(TimerCore, 0);
      drive(0, TimerCore, 0);
    end
    timed_out = (timeouts_seen != timeouts_before);
    if (timeouts_seen > timeouts_before + 1) fail("more than one timeout record for one snoop");
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      observe(TimerCore, 0);
      drive(0, TimerCore, 0);
    end
  endtask

  task automatic timeout_checks();
    longint taken;
    bit timed_out;

    cfg.timeout = 16'(Timeout);

    // Answered one cycle before the timeout after an idle stretch well past it
    for (int round = 0; round < 3; round++) begin
      idle(3 * Timeout + 7 * round);
      timed_snoop(1, Timeout - 1, taken, timed_out);
      if (timed_out) fail($sformatf("snoop answered after %0d cycles timed out", Timeout - 1));
      if (last_done.error) fail("snoop answered in time reported an error");
    end

    // Answered at the limit itself
    idle(2 * Timeout);
    timed_snoop(1, Timeout, taken, timed_out);
    if (timed_out) fail($sformatf("snoop answered after %0d cycles timed out", Timeout));

    // Never answered, after a slot that finished early and sat idle
    idle(3 * Timeout);
    timed_snoop(1, -1, taken, timed_out);
    if (!timed_out) fail("unanswered snoop logged no timeout");
    else if (last_timeout_at <= taken + longint'(Timeout)
             || last_timeout_at > taken + longint'(Timeout) + 6) begin
      fail($sformatf("unanswered snoop taken at %0d timed out at %0d, timeout %0d", taken,
                     last_timeout_at, Timeout));
    end
    if (!last_done.error) fail("timed-out snoop reported no error");

    // Held at the port for three timeouts: the wait starts at the take, so an
    // answer in time is never late, and silence times out only after the take
    idle(2 * Timeout);
    timed_snoop(3 * Timeout, Timeout - 1, taken, timed_out);
    if (timed_out || last_done.error) fail("snoop held at the port and answered in time timed out");
    idle(2 * Timeout);
    timed_snoop(3 * Timeout, -1, taken, timed_out);
    if (!timed_out) fail("snoop held at the port and never answered logged no timeout");
    else if (last_timeout_at <= taken + longint'(Timeout)
             || last_timeout_at > taken + longint'(Timeout) + 6) begin
      fail($sformatf("held snoop taken at %0d timed out at %0d, timeout %0d", taken,
                     last_timeout_at, Timeout));
    end
  endtask

  // ---------------------------------------------------------------------
  // Stash answer wait
  // ---------------------------------------------------------------------

  // A slot of its own, because the timeout checks leave the timer slot owed

  localparam int unsigned StashSlot = (TimerSlot + 1) % TRACKERS;
  localparam int unsigned OtherCore = TimerCore + 1;

  // Cycles with no traffic; the late answers of these checks are logged as
  // protocol errors, which the other checks' observer would refuse
  task automatic quiet(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      request_valid = 1'b0;
      srsp_valid = 1'b0;
      snp_grant = '0;
      snp_taken = '0;
    end
  endtask

  // One snoop on the stash slot to the timer core. The core takes it at
  // taken_after cycles from the request (never when negative) and answers
  // answer_after cycles after it took it (never when negative). The SNP is
  // granted only when grant_on is set. Returns once the slot reports done.
  task automatic stash_snoop(snp_kind_e kind, int unsigned core, bit grant_on, int taken_after,
                             int answer_after,
                             output snoop_done_t result, output bit timeout_logged,
                             output bit protocol_logged);
    longint queued;
    longint taken_at;
    longint limit;
    bit finished;

    taken_at = -1;
    timeout_logged = 0;
    protocol_logged = 0;
    finished = 0;
    result = '0;

    @(negedge clk);
    request_valid = 1'b1;
    request = make_request(StashSlot, core);
    request.kind = kind;
    if (kind == SnpStash) request.opcode = OpWriteStash;
    #1;
    if (!request_ready) fail("stash check: timer slot refused its snoop");
    queued = cycle;
    limit = queued + 4 * longint'(Timeout) + 40;

    while (!finished && cycle < limit) begin
      @(negedge clk);
      request_valid = 1'b0;
      request = '0;
      srsp_valid = 1'b0;
      srsp = '0;
      snp_taken = '0;
      if (grant_on && snp_pending[core] && !snp_grant.valid) begin
        snp_grant = '{valid: 1'b1, agent: agent_id_t'(core)};
      end else begin
        snp_grant = '0;
      end
      if (taken_after >= 0 && cycle == queued + longint'(taken_after)) begin
        snp_taken[core] = '{valid: 1'b1, tracker: tracker_id_t'(StashSlot)};
        taken_at = cycle;
      end
      if (answer_after >= 0 && taken_at >= 0 && cycle == taken_at + longint'(answer_after)) begin
        srsp_valid = 1'b1;
        srsp = make_answer(StashSlot, core);
        srsp.srsp.kind = SrspStashAccept;
      end
      #1;
      if (error_event.valid && error_event.kind == EvTimeout) timeout_logged = 1;
      if (error_event.valid && error_event.kind == EvProtocol) protocol_logged = 1;
      if (done_valid) begin
        result = done;
        finished = 1;
      end
    end
    if (!finished) fail($sformatf("stash check: snoop queued at %0d never done", queued));

    // Let a trailing record drain
    repeat (4) begin
      @(negedge clk);
      srsp_valid = 1'b0;
      snp_grant = '0;
      snp_taken = '0;
      #1;
      if (error_event.valid && error_event.kind == EvTimeout) timeout_logged = 1;
      if (error_event.valid && error_event.kind == EvProtocol) protocol_logged = 1;
    end
  endtask

  task automatic stash_checks();
    snoop_done_t result;
    bit timeout_logged;
    bit protocol_logged;
    core_vec_t target;

    target = core_vec_t'(1) << TimerCore;
    cfg.timeout = 16'(Timeout);
    request_valid = 1'b0;
    srsp_valid = 1'b0;
    wdat_valid = 1'b0;
    idle(2 * Timeout);
    if (owed_cores[StashSlot] != '0) fail("stash check: stash slot owed before the checks");

    // Taken just before the limit and accepted exactly Timeout cycles later:
    // the wait started again at the handshake, so nothing times out
    stash_snoop(SnpStash, TimerCore, 1, Timeout - 2, Timeout, result, timeout_logged, protocol_logged);
    if (timeout_logged || result.error) fail("stash check: SnpStash answered in time after a late take timed out");
    if ((result.kept & target) == '0) fail("stash check: accept after a late take not kept");
    if (owed_cores[StashSlot] != '0) fail("stash check: slot owed after an answer in time");

    // Sent but never taken: declined at the limit, and the target owes the
    // answer. Its accept then comes late and is reported.
    quiet(Timeout);
    stash_snoop(SnpStash, TimerCore, 1, -1, -1, result, timeout_logged, protocol_logged);
    if (!timeout_logged || !result.error) fail("stash check: SnpStash never taken did not time out");
    if ((result.kept & target) != '0) fail("stash check: SnpStash never taken counted as accepted");
    if (owed_cores[StashSlot] != target) begin
      fail($sformatf("stash check: owed %b after a SnpStash that left the slice", owed_cores[StashSlot]));
    end
    @(negedge clk);
    srsp_valid = 1'b1;
    srsp = make_answer(StashSlot, TimerCore);
    srsp.srsp.kind = SrspStashAccept;
    #1;
    if (!late_accept_valid || late_accept_tracker != tracker_id_t'(StashSlot)) begin
      fail("stash check: late accept not reported for its slot");
    end
    @(negedge clk);
    srsp_valid = 1'b0;
    srsp = '0;
    #1;
    if (owed_cores[StashSlot] != '0) fail("stash check: late accept did not clear the debt");

    // A late decline is only dropped
    quiet(Timeout);
    stash_snoop(SnpStash, TimerCore, 1, -1, -1, result, timeout_logged, protocol_logged);
    @(negedge clk);
    srsp_valid = 1'b1;
    srsp = make_answer(StashSlot, TimerCore);
    srsp.srsp.kind = SrspStashDecline;
    #1;
    if (late_accept_valid) fail("stash check: late decline reported as an accept");
    @(negedge clk);
    srsp_valid = 1'b0;
    srsp = '0;

    // The tracker's own snoop times out with the timer core owing, then its
    // SnpStash to the next core times out too: both debts stay, and only the
    // stash target's late accept is reported, not a stray accept from the
    // core that owes the snoop answer
    quiet(Timeout);
    stash_snoop(SnpInvalidate, TimerCore, 1, 8, -1, result, timeout_logged, protocol_logged);
    stash_snoop(SnpStash, OtherCore, 1, -1, -1, result, timeout_logged, protocol_logged);
    if (owed_cores[StashSlot] != (target | (core_vec_t'(1) << OtherCore))) begin
      fail($sformatf("stash check: owed %b after two timeouts of one slot", owed_cores[StashSlot]));
    end
    @(negedge clk);
    srsp_valid = 1'b1;
    srsp = make_answer(StashSlot, TimerCore);
    srsp.srsp.kind = SrspStashAccept;
    #1;
    if (late_accept_valid) fail("stash check: accept from a core owing a snoop answer reported");
    @(negedge clk);
    srsp = make_answer(StashSlot, OtherCore);
    srsp.srsp.kind = SrspStashAccept;
    #1;
    if (!late_accept_valid) fail("stash check: stash target's late accept not reported");
    @(negedge clk);
    srsp_valid = 1'b0;
    srsp = '0;
    #1;
    if (owed_cores[StashSlot] != '0) fail("stash check: debts left after both late answers");

    // A SnpStash that never left the slice is owed nothing after its timeout
    quiet(Timeout);
    stash_snoop(SnpStash, TimerCore, 0, -1, -1, result, timeout_logged, protocol_logged);
    if (!timeout_logged || !result.error) fail("stash check: SnpStash held in the slice did not time out");
    if (owed_cores[StashSlot] != '0) fail("stash check: SnpStash that never left the slice is owed");
    quiet(Timeout);
  endtask

  // ---------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------

  initial begin
    cycle = 0;
    errors = 0;
    worst_passed = 0;
    snoops_sent = 0;
    timeouts_seen = 0;
    last_timeout_at = 0;
    dones_seen = 0;
    last_done = '0;
    cfg = '0;
    request_valid = 1'b0;
    request = '0;
    snp_grant = '0;
    srsp_valid = 1'b0;
    srsp = '0;
    wdat_valid = 1'b0;
    wdat = '0;
    snp_taken = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      state[t] = SlotIdle;
      queued_at[t] = 0;
      passed_by[t] = 0;
      idle_queue.push_back(t);
    end

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    fairness();
    timeout_checks();
    stash_checks();

    if (errors == 0) begin
      $display("PASS tb_snoop: %0d snoops, at most %0d passed one, TRACKERS=%0d", snoops_sent,
               worst_passed, TRACKERS);
    end else begin
      $display("FAIL tb_snoop: %0d errors", errors);
    end
    $finish;
  end

endmodule
