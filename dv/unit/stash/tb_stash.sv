// Stash unit alone: random offers on every slot, accepted, declined, skipped
// for a target that still owes the slot an answer, stash data that the
// target takes at once or long after, CompAcks that come on time, late, from
// the wrong core or never, and accepts after a timeout

module tb_stash;
  import smn_pkg::*;
  import smn_slice_pkg::*;

  parameter int unsigned TRACKERS = 8;
  parameter int unsigned TIMEOUT = 24;
  parameter int unsigned OFFERS = 2000;

  localparam longint MaxCycles = 400000;

  // ---------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------

  logic                                 clk;
  logic                                 rst_n;
  logic           [     TRACKERS-1:0]   offer_valid;
  stash_offer_t   [     TRACKERS-1:0]   offer;
  logic           [     TRACKERS-1:0]   accept;
  logic           [     TRACKERS-1:0]   finished;
  logic           [     TRACKERS-1:0]   timed_out;
  logic           [     TRACKERS-1:0]   owed;
  logic           [     TRACKERS-1:0]   snoop_request;
  snoop_request_t [     TRACKERS-1:0]   snoop;
  logic           [     TRACKERS-1:0]   snoop_issued;
  logic           [     TRACKERS-1:0]   snoop_open;
  logic           [     TRACKERS-1:0]   snoop_done;
  snoop_done_t                          snoop_done_data;
  core_vec_t      [     TRACKERS-1:0]   snoop_owed;
  logic           [     TRACKERS-1:0]   write_request;
  data_write_t    [     TRACKERS-1:0]   write;
  logic           [     TRACKERS-1:0]   write_issued;
  logic           [     TRACKERS-1:0]   write_open;
  logic           [     TRACKERS-1:0]   write_done;
  logic           [     TRACKERS-1:0]   data_queued;
  logic           [     TRACKERS-1:0]   late_accept;
  rdat_taken_t    [    NumAgents-1:0]   rdat_taken;
  logic           [     TRACKERS-1:0]   take_wait;
  logic           [     TRACKERS-1:0]   ack_taken;
  logic           [     TRACKERS-1:0]   ack_waiting;
  logic           [     TRACKERS-1:0]   ack_expired;
  logic                                 srsp_valid;
  slice_srsp_t                          srsp;
  logic                                 ack_expected;

  smn_stash #(
      .TRACKERS(TRACKERS)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .offer_valid_i    (offer_valid),
      .offer_i          (offer),
      .accept_o         (accept),
      .finished_o       (finished),
      .timed_out_o      (timed_out),
      .owed_o           (owed),
      .snoop_request_o  (snoop_request),
      .snoop_o          (snoop),
      .snoop_issued_i   (snoop_issued),
      .snoop_open_o     (snoop_open),
      .snoop_done_i     (snoop_done),
      .snoop_done_data_i(snoop_done_data),
      .snoop_owed_i     (snoop_owed),
      .late_accept_i    (late_accept),
      .write_request_o  (write_request),
      .write_o          (write),
      .write_issued_i   (write_issued),
      .write_open_o     (write_open),
      .write_done_i     (write_done),
      .data_queued_i    (data_queued),
      .rdat_taken_i     (rdat_taken),
      .take_wait_o      (take_wait),
      .ack_taken_o      (ack_taken),
      .ack_waiting_o    (ack_waiting),
      .ack_expired_i    (ack_expired),
      .srsp_valid_i     (srsp_valid),
      .srsp_i           (srsp),
      .ack_expected_o   (ack_expected)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------

  longint      cycle;
  int unsigned errors;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("[%0d] ERROR %s", cycle, message);
    end
  endfunction

  typedef enum {
    SlotIdle,
    SlotAsk,
    SlotAnswer,
    SlotWrite,
    SlotWait,
    SlotHold
  } slot_state_e;

  // What each offer should see, kept from the stimulus alone
  slot_state_e state       [TRACKERS];
  longint      due         [TRACKERS];
  bit          will_accept [TRACKERS];
  bit          accepted    [TRACKERS];
  bit          data_sent   [TRACKERS];
  bit          data_done   [TRACKERS];
  longint      data_due    [TRACKERS];
  bit          queued      [TRACKERS];
  longint      queue_due   [TRACKERS];
  longint      queued_at   [TRACKERS];
  bit          taken       [TRACKERS];
  bit          take_now    [TRACKERS];
  longint      take_due    [TRACKERS];
  bit          acked       [TRACKERS];
  bit          gave_up     [TRACKERS];
  int          ack_delay   [TRACKERS];
  longint      open_cycles [TRACKERS];
  bit          debt        [TRACKERS];
  longint      late_due    [TRACKERS];

  // An accept that comes after the answer timed out: planned, asked for,
  // sent, then done in the array controller and queued in either order
  typedef enum {
    LateNone,
    LatePlanned,
    LateAsk,
    LateSent
  } late_state_e;

  late_state_e late_state        [TRACKERS];
  longint      late_accept_due   [TRACKERS];
  bit          late_done         [TRACKERS];
  bit          late_queued       [TRACKERS];
  longint      late_done_due     [TRACKERS];
  longint      late_queue_due    [TRACKERS];

  int unsigned started;
  int unsigned accepts;
  int unsigned declines;
  int unsigned skips;
  int unsigned others_owed;
  int unsigned acks_on_time;
  int unsigned timeouts_seen;
  int unsigned late_acks;
  int unsigned stray_acks;
  int unsigned late_accepts;
  int unsigned late_takes;

  function automatic slice_srsp_t make_ack(int unsigned slot, core_id_t core);
    slice_srsp_t s;
    s = '0;
    s.srsp.kind = SrspCompAck;
    s.srsp.handle = '{snoop: 1'b0, tracker: tracker_id_t'(slot)};
    s.srsp.state = PrivI;
    s.core = core;
    return s;
  endfunction

  function automatic void check_requests(int unsigned t);
    data_write_t expected_write;
    if (snoop_request[t] != (state[t] == SlotAsk)) begin
      fail($sformatf("slot %0d: SnpStash request %0b in state %s", t, snoop_request[t],
                     state[t].name()));
    end
    if (snoop_request[t]) begin
      if (snoop[t].kind != SnpStash || snoop[t].tracker != tracker_id_t'(t)
          || snoop[t].cores != (core_vec_t'(1) << offer[t].target)
          || snoop[t].line_addr != offer[t].line_addr || snoop[t].sink != SinkDrop
          || snoop[t].opcode != OpWriteStash) begin
        fail($sformatf("slot %0d: wrong SnpStash request", t));
      end
    end
    if (snoop_open[t] != (state[t] == SlotAnswer)) begin
      fail($sformatf("slot %0d: answer wait %0b in state %s", t, snoop_open[t], state[t].name()));
    end
    if (write_request[t] != (state[t] == SlotWrite || late_state[t] == LateAsk)) begin
      fail($sformatf("slot %0d: line write request %0b in state %s", t, write_request[t],
                     state[t].name()));
    end
    if (write_request[t]) begin
      expected_write = '0;
      expected_write.set = offer[t].set;
      expected_write.way = offer[t].way;
      expected_write.tracker = tracker_id_t'(t);
      expected_write.respond = 1'b1;
      expected_write.header.agent = agent_id_t'(offer[t].target);
      expected_write.header.handle = '{snoop: 1'b0, tracker: tracker_id_t'(t)};
      expected_write.header.state = PrivE;
      expected_write.header.stash = 1'b1;
      if (late_state[t] == LateAsk) begin
        expected_write.header.state = PrivI;
        expected_write.header.protocol_error = 1'b1;
        expected_write.blank = 1'b1;
      end
      if (write[t] != expected_write) begin
        fail($sformatf("slot %0d: wrong line write to the target", t));
      end
    end
    if (write_open[t] != ((data_sent[t] && !data_done[t] && offer_valid[t])
        || (late_state[t] == LateSent && !late_done[t]))) begin
      fail($sformatf("slot %0d: line write done expected %0b", t, write_open[t]));
    end
    if (owed[t] != (debt[t] || late_state[t] inside {LateAsk, LateSent})) begin
      fail($sformatf("slot %0d: owed %0b, expected CompAck %0b, late answer %s", t, owed[t],
                     debt[t], late_state[t].name()));
    end
    if (ack_waiting[t] != (ack_open(t) && taken[t])) begin
      fail($sformatf("slot %0d: CompAck wait %0b, expected %0b", t, ack_waiting[t],
                     ack_open(t) && taken[t]));
    end
    if (ack_taken[t] != (ack_open(t) && !taken[t] && take_now[t])) begin
      fail($sformatf("slot %0d: take of the data reported %0b", t, ack_taken[t]));
    end
    if (take_wait[t] != (ack_open(t) && !taken[t])) begin
      fail($sformatf("slot %0d: wait for the take %0b", t, take_wait[t]));
    end
  endfunction

  // A CompAck is taken from the cycle after beat 0 of the line is queued
  // until the CompAck or the timeout. The wait for it starts when the target
  // takes the last beat. It may last TIMEOUT cycles; in the one after, the
  // tracker's timer expires it and the offer gives up.
  function automatic bit ack_open(int unsigned t);
    return offer_valid[t] && accepted[t] && queued[t] && !acked[t] && !gave_up[t];
  endfunction

  // ---------------------------------------------------------------------
  // Stimulus and checks, one cycle at a time
  // ---------------------------------------------------------------------

  task automatic step();
    int done_slot;
    int write_done_slot;
    int queued_slot;
    int late_slot;
    int ack_slot;
    bit ack_late;
    bit ack_stray;
    @(negedge clk);
    snoop_issued = '0;
    snoop_done = '0;
    snoop_done_data = '0;
    write_issued = '0;
    write_done = '0;
    data_queued = '0;
    late_accept = '0;
    srsp_valid = 1'b0;
    srsp = '0;

    // Offers come and go
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (state[t] == SlotIdle && !debt[t] && late_state[t] == LateNone && cycle >= due[t]
          && started < OFFERS
          && $urandom_range(3) == 0) begin
        started++;
        offer_valid[t] = 1'b1;
        offer[t] = '{
            target: core_id_t'($urandom_range(NumCores - 1)),
            line_addr: line_addr_t'({$urandom, $urandom}),
            set: set_t'($urandom),
            way: way_t'($urandom)
        };
        will_accept[t] = $urandom_range(1);
        accepted[t] = 1'b0;
        data_sent[t] = 1'b0;
        data_done[t] = 1'b0;
        queued[t] = 1'b0;
        taken[t] = 1'b0;
        acked[t] = 1'b0;
        gave_up[t] = 1'b0;
        open_cycles[t] = 0;
        ack_delay[t] = ($urandom_range(3) == 0) ? -1 : $urandom_range(TIMEOUT > 4 ? TIMEOUT - 4 : 0);
        state[t] = SlotAsk;

        // The slot's own snoops are over, but a timed-out one may still be
        // owed an answer, by the target or by other cores
        snoop_owed[t] = '0;
        case ($urandom_range(5))
          0: begin
            snoop_owed[t] = core_vec_t'({$urandom, $urandom});
            snoop_owed[t][offer[t].target] = 1'b1;
            accepted[t] = 1'b0;
            state[t] = SlotWait;
            skips++;
          end
          1: begin
            snoop_owed[t] = core_vec_t'({$urandom, $urandom});
            snoop_owed[t][offer[t].target] = 1'b0;
            if (snoop_owed[t] != '0) others_owed++;
          end
          default: ;
        endcase
      end else if (state[t] == SlotHold && cycle >= due[t]) begin
        offer_valid[t] = 1'b0;
        state[t] = SlotIdle;
      end else if (state[t] == SlotIdle) begin
        snoop_owed[t] = core_vec_t'({$urandom, $urandom});
      end else if ($urandom_range(7) == 0) begin
        snoop_owed[t][$urandom_range(NumCores - 1)] = 1'b0;
      end
    end
    #1;

    // The target takes the last beat of the stash data, at most one line per
    // core and cycle. Takes of other lines of the core, with stash clear, and
    // of other slices' trackers never count.
    rdat_taken = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      take_now[t] = 1'b0;
      if (ack_open(t) && !taken[t] && cycle >= take_due[t]
          && !rdat_taken[offer[t].target].valid) begin
        rdat_taken[offer[t].target] = '{valid: 1'b1, stash: 1'b1, txn_id: '0,
                                        tracker: tracker_id_t'(t)};
        take_now[t] = 1'b1;
      end
    end
    for (int unsigned a = 0; a < NumAgents; a++) begin
      if (!rdat_taken[a].valid && $urandom_range(7) == 0) begin
        rdat_taken[a] = '{valid: 1'b1, stash: 1'b0, txn_id: txn_id_t'($urandom),
                          tracker: tracker_id_t'($urandom_range(TRACKERS - 1))};
      end
    end

    // The tracker's timer, modelled by the cycles of the wait
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      ack_expired[t] = ack_open(t) && taken[t] && open_cycles[t] >= longint'(TIMEOUT);
    end
    #1;

    // Requests seen against what the stimulus allows
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      check_requests(t);
    end

    // One snoop answer, one write done and one SRSP per cycle at most
    done_slot = -1;
    write_done_slot = -1;
    queued_slot = -1;
    late_slot = -1;
    ack_slot = -1;
    ack_late = 1'b0;
    ack_stray = 1'b0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (state[t] == SlotAsk && $urandom_range(1) == 0) begin
        snoop_issued[t] = 1'b1;
      end
      if (done_slot < 0 && state[t] == SlotAnswer && cycle >= due[t]) begin
        done_slot = t;
      end
      if ((state[t] == SlotWrite || late_state[t] == LateAsk) && $urandom_range(1) == 0) begin
        write_issued[t] = 1'b1;
      end
      if (write_done_slot < 0 && data_sent[t] && !data_done[t] && cycle >= data_due[t]) begin
        write_done_slot = t;
      end
      if (write_done_slot < 0 && late_state[t] == LateSent && !late_done[t]
          && cycle >= late_done_due[t]) begin
        write_done_slot = t;
      end
      if (queued_slot < 0 && data_sent[t] && !queued[t] && cycle >= queue_due[t]) begin
        queued_slot = t;
      end
      if (queued_slot < 0 && late_state[t] == LateSent && !late_queued[t]
          && cycle >= late_queue_due[t]) begin
        queued_slot = t;
      end
      if (late_slot < 0 && late_state[t] == LatePlanned && cycle >= late_accept_due[t]) begin
        late_slot = t;
      end
      if (ack_slot < 0 && ack_open(t) && taken[t] && ack_delay[t] >= 0
          && open_cycles[t] >= ack_delay[t]) begin
        ack_slot = t;
      end
      if (ack_slot < 0 && debt[t] && cycle >= late_due[t]) begin
        ack_slot = t;
        ack_late = 1'b1;
      end
    end

    if (done_slot >= 0) begin
      snoop_done[done_slot] = 1'b1;
      snoop_done_data.tracker = tracker_id_t'(done_slot);
      snoop_done_data.kept = core_vec_t'({$urandom, $urandom});
      snoop_done_data.kept[offer[done_slot].target] = will_accept[done_slot];
    end
    if (write_done_slot >= 0) begin
      write_done[write_done_slot] = 1'b1;
    end
    if (queued_slot >= 0) begin
      data_queued[queued_slot] = 1'b1;
    end
    if (late_slot >= 0) begin
      late_accept[late_slot] = 1'b1;
    end

    // A CompAck from a core other than the target never counts
    if (ack_slot >= 0) begin
      srsp_valid = 1'b1;
      srsp = make_ack(ack_slot, offer[ack_slot].target);
    end else if ($urandom_range(15) == 0) begin
      int unsigned t;
      t = $urandom_range(TRACKERS - 1);
      srsp_valid = 1'b1;
      srsp = make_ack(t, offer[t].target + core_id_t'(1 + $urandom_range(NumCores - 2)));
      ack_stray = 1'b1;
    end
    #1;

    if (done_slot >= 0 && accept[done_slot] != will_accept[done_slot]) begin
      fail($sformatf("slot %0d: accept %0b for an answer that %0s", done_slot, accept[done_slot],
                     will_accept[done_slot] ? "accepts" : "declines"));
    end
    if ((accept & ~snoop_done) != '0) begin
      fail("accept without an answer");
    end
    if (srsp_valid && ack_expected != (ack_slot >= 0 && !ack_late)) begin
      fail($sformatf("CompAck for slot %0d taken %0b (late %0b, stray %0b)", srsp.srsp.handle.tracker,
                     ack_expected, ack_late, ack_stray));
    end
    if (ack_stray) begin
      stray_acks++;
    end

    // Bookkeeping of the cycle's events
    @(posedge clk);
    #1;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      bit was_open;
      bit ack_now;
      was_open = ack_open(t) && (taken[t] || take_now[t]);
      ack_now = 1'b0;
      if (take_now[t]) begin
        taken[t] = 1'b1;
        if (cycle - queued_at[t] > longint'(TIMEOUT)) late_takes++;
      end
      if (snoop_issued[t]) begin
        state[t] = SlotAnswer;
        due[t] = cycle + $urandom_range(1, 30);
      end
      if (snoop_done[t]) begin
        accepted[t] = will_accept[t];
        state[t] = will_accept[t] ? SlotWrite : SlotWait;
        if (will_accept[t]) accepts++;
        else declines++;
        // A decline may be a timed-out answer whose accept comes later
        if (!will_accept[t] && $urandom_range(2) == 0) begin
          late_state[t] = LatePlanned;
          late_accept_due[t] = cycle + $urandom_range(0, 40);
        end
      end
      if (late_accept[t]) begin
        late_state[t] = LateAsk;
        late_done[t] = 1'b0;
        late_queued[t] = 1'b0;
      end
      if (write_issued[t] && late_state[t] == LateAsk) begin
        late_state[t] = LateSent;
        late_done_due[t] = cycle + $urandom_range(1, 12);
        late_queue_due[t] = cycle + $urandom_range(1, 12);
      end else if (write_issued[t]) begin
        data_sent[t] = 1'b1;
        data_due[t] = cycle + $urandom_range(1, 12);
        queue_due[t] = cycle + $urandom_range(1, 12);
        state[t] = SlotWait;
      end
      if (write_done[t] && late_state[t] == LateSent && !late_done[t]) begin
        late_done[t] = 1'b1;
      end else if (write_done[t]) begin
        data_done[t] = 1'b1;
      end
      if (data_queued[t] && late_state[t] == LateSent) begin
        late_queued[t] = 1'b1;
      end else if (data_queued[t]) begin
        queued[t] = 1'b1;
        queued_at[t] = cycle;
        take_due[t] = cycle + ($urandom_range(3) == 0 ? $urandom_range(TIMEOUT, 3 * TIMEOUT)
                                                       : $urandom_range(0, 3));
      end
      if (late_state[t] == LateSent && late_done[t] && late_queued[t]) begin
        late_state[t] = LateNone;
        due[t] = cycle + 1;
        late_accepts++;
      end
      if (srsp_valid && ack_slot == int'(t)) begin
        if (ack_late) begin
          debt[t] = 1'b0;
          due[t] = cycle + 1;
          late_acks++;
        end else begin
          acked[t] = 1'b1;
          ack_now = 1'b1;
          acks_on_time++;
        end
      end
      if (was_open) begin
        open_cycles[t]++;
      end

      // The offer gives up exactly when the wait has lasted more than TIMEOUT
      // cycles
      if (offer_valid[t] && timed_out[t] != gave_up[t]) begin
        if (!gave_up[t] && was_open && open_cycles[t] == longint'(TIMEOUT) + 1) begin
          // A CompAck in the last cycle of the wait is taken and owes nothing
          gave_up[t] = 1'b1;
          debt[t] = !ack_now;
          late_due[t] = cycle + $urandom_range(1, 60);
          timeouts_seen++;
        end else begin
          fail($sformatf("slot %0d: timed out %0b after %0d cycles of waiting", t, timed_out[t],
                         open_cycles[t]));
          gave_up[t] = timed_out[t];
        end
      end
      if (was_open && !acked[t] && !gave_up[t] && open_cycles[t] > longint'(TIMEOUT) + 1) begin
        fail($sformatf("slot %0d: wait open for %0d cycles", t, open_cycles[t]));
      end

      if (offer_valid[t] && state[t] == SlotWait) begin
        bit expected;
        expected = !accepted[t] || (data_done[t] && (acked[t] || gave_up[t]));
        if (finished[t] != expected) begin
          fail($sformatf("slot %0d: finished %0b, expected %0b", t, finished[t], expected));
        end
        if (expected) begin
          state[t] = SlotHold;
          due[t] = cycle + 1 + $urandom_range(0, 4);
        end
      end else if (offer_valid[t] && finished[t] && state[t] != SlotHold) begin
        fail($sformatf("slot %0d: finished in state %s", t, state[t].name()));
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Core 3 still owes slot 0 the answer to a timed-out snoop when slot 0
  // offers it a stash. No SnpStash may go out, even after the answer comes,
  // and the offer finishes as a decline. With only core 5 owing, the SnpStash
  // goes out as usual.
  task automatic directed_owed_target();
    @(negedge clk);
    offer[0] = '{target: core_id_t'(3), line_addr: line_addr_t'(64'h1234), set: '0, way: '0};
    snoop_owed[0] = core_vec_t'(1) << 3;
    offer_valid[0] = 1'b1;
    #1;
    if (snoop_request[0]) fail("directed: SnpStash asked of a target that owes an answer");
    @(negedge clk);
    if (!finished[0] || accept[0] || snoop_open[0] || snoop_request[0]) begin
      fail($sformatf("directed: offer to an owing target not declined at once (finished %0b)",
                     finished[0]));
    end
    snoop_owed[0] = '0;
    repeat (3) begin
      @(negedge clk);
      #1;
      if (snoop_request[0] || !finished[0]) fail("directed: offer resumed after the late answer");
    end
    offer_valid[0] = 1'b0;
    @(negedge clk);

    offer[0].target = core_id_t'(3);
    snoop_owed[0] = core_vec_t'(1) << 5;
    offer_valid[0] = 1'b1;
    #1;
    if (!snoop_request[0] || finished[0]) fail("directed: SnpStash held back for another core's debt");
    snoop_issued[0] = 1'b1;
    @(negedge clk);
    snoop_issued[0] = 1'b0;
    snoop_done[0] = 1'b1;
    snoop_done_data = '0;
    @(negedge clk);
    snoop_done[0] = 1'b0;
    if (!finished[0]) fail("directed: declined offer not finished");
    @(negedge clk);
    offer_valid[0] = 1'b0;
    snoop_owed[0] = '0;
    repeat (2) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------

  initial begin
    bit busy;
    cycle = 0;
    errors = 0;
    started = 0;
    accepts = 0;
    declines = 0;
    skips = 0;
    others_owed = 0;
    acks_on_time = 0;
    timeouts_seen = 0;
    late_acks = 0;
    stray_acks = 0;
    late_accepts = 0;
    late_takes = 0;
    rdat_taken = '0;
    offer_valid = '0;
    offer = '0;
    snoop_issued = '0;
    snoop_done = '0;
    snoop_done_data = '0;
    snoop_owed = '0;
    write_issued = '0;
    write_done = '0;
    data_queued = '0;
    late_accept = '0;
    ack_expired = '0;
    srsp_valid = 1'b0;
    srsp = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      state[t] = SlotIdle;
      late_state[t] = LateNone;
      debt[t] = 1'b0;
      late_due[t] = 0;
      due[t] = 0;
    end

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    directed_owed_target();

    busy = 1'b1;
    while (busy && cycle < MaxCycles) begin
      step();
      busy = (started < OFFERS);
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        busy |= (state[t] != SlotIdle) || (late_state[t] != LateNone) || debt[t];
      end
    end
    if (busy) begin
      fail("offers still running at the end");
    end
    if (accepts == 0 || declines == 0 || acks_on_time == 0 || timeouts_seen == 0 || late_acks == 0
        || stray_acks == 0 || skips == 0 || others_owed == 0 || late_accepts == 0
        || late_takes == 0) begin
      fail($sformatf("a case never happened: %0d accepts, %0d declines, %0d CompAcks, %0d timeouts, %0d late, %0d stray, %0d skipped, %0d with others owed, %0d late accepts, %0d data taken after the timeout",
                     accepts, declines, acks_on_time, timeouts_seen, late_acks, stray_acks, skips,
                     others_owed, late_accepts, late_takes));
    end

    if (errors == 0) begin
      $display("PASS tb_stash: %0d offers, %0d accepted, %0d declined, %0d skipped, %0d timed out, %0d late CompAcks, %0d late accepts answered, TRACKERS=%0d",
               started, accepts, declines, skips, timeouts_seen, late_acks, late_accepts, TRACKERS);
    end else begin
      $display("FAIL tb_stash: %0d errors", errors);
    end
    $finish;
  end

endmodule
