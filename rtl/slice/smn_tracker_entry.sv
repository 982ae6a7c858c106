// One transaction tracker
//
// A tracker holds one request from allocation to the release of its line
// locks. After its lookup pass it keeps the decision and a set of progress
// flags (what has been sent, what has come back), and the sequence block
// derives from them each cycle which message, array access or pass it may
// ask for next. It releases once every message has been sent and answered,
// every array write is done and no snoop is outstanding.

`include "smn_assert.svh"

module smn_tracker_entry
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned SLICE_INDEX = 0,
    parameter int unsigned INDEX = 0,
    parameter int unsigned TRACKERS = 48,
    parameter int unsigned READ_CYCLES = 1024,
    parameter int unsigned WRITE_CYCLES = 1024,
    parameter int unsigned ARRAY_WAIT = 64
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [15:0] timeout_i,

    // Allocation and lookup results
    input  logic           alloc_i,
    input  tracker_alloc_t alloc_data_i,
    input  logic           result_i,
    input  lookup_result_t result_data_i,
    input  logic           wake_i,
    output logic           free_o,
    output agent_id_t      agent_o,

    // Retry and completion passes
    output logic  pass_request_o,
    output logic  pass_complete_o,
    output pass_t pass_o,
    input  logic  pass_issued_i,

    // Release of the line locks
    output logic          release_request_o,
    output lock_release_t release_o,
    input  logic          release_issued_i,

    // Retirement toward the agent's allowance once the final RSP has left,
    // or the end of a maintenance step and its memory write error
    output logic retire_request_o,
    output logic retire_maint_o,
    output logic retire_error_o,
    input  logic retire_issued_i,

    // Snoops
    output logic           snoop_request_o,
    output snoop_request_t snoop_o,
    input  logic           snoop_issued_i,
    input  logic           snoop_done_i,
    input  snoop_done_t    snoop_done_data_i,

    // Stash offer, held until the stash unit reports it finished
    output logic         offer_valid_o,
    output stash_offer_t offer_o,
    input  logic         stash_accept_i,
    input  logic         stash_finished_i,
    input  logic         stash_timed_out_i,
    input  logic         stash_owed_i,

    // The stash CompAck wait runs on our timer, which is idle by then, from
    // the cycle the target's take is reported
    input  logic stash_taken_i,
    input  logic stash_waiting_i,
    output logic stash_expired_o,

    // Memory read
    output logic      mem_request_o,
    output mem_read_t mem_o,
    input  logic      mem_issued_i,
    input  logic      mem_done_i,
    input  logic      mem_error_i,

    // Array read
    output logic       read_request_o,
    output data_read_t read_o,
    input  logic       read_issued_i,
    input  logic       read_accepted_i,

    // Line buffer out to the array or the requester
    output logic        write_request_o,
    output data_write_t write_o,
    input  logic        write_issued_i,
    input  logic        write_done_i,

    // Beat 0 of a line for this tracker entered the response queue
    input logic         data_queued_i,
    input rdat_header_t data_queued_data_i,

    // Line buffer beats in
    input  logic       linebuf_write_i,
    input  logic       linebuf_beat_i,
    input  logic       linebuf_error_i,
    output logic [1:0] wdat_open_o,
    output logic       wdat_operand_o,
    input  logic       operand_write_i,

    // CompAck from the requester
    output logic      ack_open_o,
    output agent_id_t ack_agent_o,
    input  logic      ack_i,

    // Handshakes at our agent's port of RSP and of last RDAT beats that ask
    // for an answer, for any tracker
    input taken_t      rsp_taken_i,
    input rdat_taken_t rdat_taken_i,

    // Waits on a take for the retirement bound: ours, those of our snoops or
    // stash data, and those of any tracker of the slice
    output logic take_wait_o,
    input  logic held_i,
    input  logic slice_held_i,

    // Answers still owed after a timeout; a late one is dropped by the
    // tracker and only clears the debt
    output logic [1:0] wdat_owed_o,
    output logic       ack_owed_o,
    input  logic       wdat_late_i,
    input  logic       wdat_late_beat_i,
    input  logic       ack_late_i,
    input  logic       snoop_owed_i,

    // Writeback entry of a clean operation's memory write
    output logic        wb_request_o,
    output wb_request_t wb_o,
    input  logic        wb_request_issued_i,
    input  logic        wb_granted_i,
    input  wb_id_t      wb_granted_id_i,
    input  logic        wb_done_i,
    input  logic        wb_error_i,

    // RSP
    output logic       rsp_request_o,
    output slice_rsp_t rsp_o,
    input  logic       rsp_issued_i,

    // Writeback entry of the victim
    output logic   commit_request_o,
    output wb_id_t commit_id_o,
    output logic   commit_drop_o,
    input  logic   commit_issued_i,

    // Error record, a timeout or an illegal request
    output logic         record_request_o,
    output error_event_t record_o,
    input  logic         record_issued_i
);

  typedef enum logic [2:0] {
    StIdle,
    StLookup,
    StParked,
    StRetry,
    StFlow,
    StRelease,
    StDrain,
    StOwed
  } state_e;

  state_e                   state_q;
  state_e                   state_d;
  logic                     woken_q;

  tracker_request_t         request;
  tracker_decision_t        decision;
  tracker_flags_t           flags_q;
  way_update_t              update_q;
  llc_state_e               previous_state_q;
  logic              [15:0] timer_q;
  wb_id_t                   victim_wb_id_q;
  logic              [ 1:0] beats_q;
  logic                     operand_q;
  logic                     linebuf_error_q;
  logic              [ 1:0] wdat_owed_q;
  logic                     ack_owed_q;

  logic                     in_flow;
  logic                     lookup_result;
  logic                     complete_result;
  logic                     take_decision;
  logic                     result_error;
  logic                     refused;
  dir_entry_t               maint_entry;

  assign in_flow = (state_q == StFlow);
  assign lookup_result = result_i && (result_data_i.kind != PassComplete);
  assign complete_result = result_i && (result_data_i.kind == PassComplete);

  // ---------------------------------------------------------------------
  // Request and decision
  // ---------------------------------------------------------------------

  smn_tracker_decision u_decision (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (alloc_i),
      .alloc_data_i   (alloc_data_i),
      .in_lookup_i    (state_q == StLookup),
      .lookup_result_i(lookup_result),
      .result_data_i  (result_data_i),
      .request_o      (request),
      .decision_o     (decision),
      .take_decision_o(take_decision),
      .result_error_o (result_error),
      .refused_o      (refused),
      .maint_entry_o  (maint_entry)
  );

  // Scrub step
  logic scrub_step;
  logic scrub_read_q;

  // A step that found its way valid and unlocked sends the line through the
  // data controller, which corrects it, writes it back if needed and then
  // reports a write completion for this tracker. Any other step ends at once.
  // Its retirement goes out as a request's, which the arbiter counts for no
  // agent because the tracker was taken for maintenance, so the flush engine
  // never sees it.
  assign scrub_step = request.maint && (request.maint_req.kind == MaintScrub);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_read_q <= 1'b0;
    end else if (state_q == StLookup && result_i) begin
      scrub_read_q <= scrub_step && (result_data_i.outcome == OutcomeDone) && result_data_i.hit;
    end
  end

  `SMN_ASSERT(ScrubDoneAfterRead,
              write_done_i && scrub_read_q |-> flags_q.read_sent && !flags_q.write_done)

  // ---------------------------------------------------------------------
  // Next steps
  // ---------------------------------------------------------------------

  logic snoops_settled;
  logic clean_write;
  logic victim_read_needed;
  logic write_respond;
  logic dbid_request;
  logic comp_needed;
  logic waiting;
  logic done;

  smn_tracker_sequence #(
      .SLICE_INDEX(SLICE_INDEX),
      .INDEX      (INDEX)
  ) u_sequence (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .request_i           (request),
      .decision_i          (decision),
      .flags_i             (flags_q),
      .previous_state_i    (previous_state_q),
      .victim_wb_id_i      (victim_wb_id_q),
      .beats_i             (beats_q),
      .operand_i           (operand_q),
      .linebuf_error_i     (linebuf_error_q),
      .message_taken_i     (flags_q.message_taken),
      .in_flow_i           (in_flow),
      .rsp_window_i        (state_q inside {StFlow, StRelease, StDrain}),
      .stash_finished_i    (stash_finished_i),
      .stash_timed_out_i   (stash_timed_out_i),
      .scrub_read_i        (scrub_read_q),
      .snoops_settled_o    (snoops_settled),
      .clean_write_o       (clean_write),
      .victim_read_needed_o(victim_read_needed),
      .write_respond_o     (write_respond),
      .dbid_request_o      (dbid_request),
      .comp_needed_o       (comp_needed),
      .waiting_o           (waiting),
      .done_o              (done),
      .pass_complete_o     (pass_complete_o),
      .snoop_request_o     (snoop_request_o),
      .snoop_o             (snoop_o),
      .mem_request_o       (mem_request_o),
      .mem_o               (mem_o),
      .read_request_o      (read_request_o),
      .read_o              (read_o),
      .write_request_o     (write_request_o),
      .write_o             (write_o),
      .wdat_open_o         (wdat_open_o),
      .ack_open_o          (ack_open_o),
      .rsp_request_o       (rsp_request_o),
      .rsp_o               (rsp_o),
      .commit_request_o    (commit_request_o),
      .commit_id_o         (commit_id_o),
      .commit_drop_o       (commit_drop_o),
      .wb_request_o        (wb_request_o),
      .wb_o                (wb_o),
      .record_request_o    (record_request_o),
      .record_o            (record_o),
      .offer_valid_o       (offer_valid_o),
      .offer_o             (offer_o),
      .update_i            (update_q),
      .pass_o              (pass_o),
      .release_o           (release_o)
  );

  assign wdat_operand_o = decision.atomic;
  assign ack_agent_o = request.agent;
  assign wdat_owed_o = wdat_owed_q;
  assign ack_owed_o = ack_owed_q;

  // ---------------------------------------------------------------------
  // Lifecycle
  // ---------------------------------------------------------------------

  logic owed;

  assign owed = (wdat_owed_q != '0) || ack_owed_q || snoop_owed_i || stash_owed_i;

  assign free_o = (state_q == StIdle);
  assign agent_o = request.agent;

  assign pass_request_o = (state_q == StRetry) || pass_complete_o;

  assign release_request_o = (state_q == StRelease);

  // The final Comp may still wait on the agent's ready after the release. A
  // maintenance step counts against no agent and reports its end instead.
  assign retire_request_o = ((state_q == StRelease && release_issued_i) || state_q == StDrain)
      && (!comp_needed || flags_q.rsp_sent) && !flags_q.retire_sent;
  assign retire_maint_o = request.maint && !scrub_step;
  assign retire_error_o = flags_q.wb_error;

  always_comb begin
    state_d = state_q;
    case (state_q)
      StIdle: begin
        if (alloc_i) begin
          state_d = StLookup;
        end
      end
      StLookup: begin
        if (lookup_result) begin
          case (result_data_i.outcome)
            OutcomePark, OutcomeParkWay: state_d = (woken_q || wake_i) ? StRetry : StParked;
            OutcomeReplay: state_d = StRetry;
            OutcomeDone, OutcomeError: state_d = StFlow;
            default: state_d = StFlow;
          endcase
        end
      end
      StParked: begin
        if (wake_i) begin
          state_d = StRetry;
        end
      end
      StRetry: begin
        if (pass_issued_i) begin
          state_d = StLookup;
        end
      end
      StFlow: begin
        if (done) begin
          state_d = StRelease;
        end
      end
      StRelease: begin
        if (release_issued_i) begin
          state_d = StDrain;
        end
      end
      StDrain: begin
        if (flags_q.retire_sent || retire_issued_i) begin
          state_d = owed ? StOwed : StIdle;
        end
      end
      StOwed: begin
        if (!owed) begin
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      woken_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q != StLookup) begin
        woken_q <= 1'b0;
      end else if (wake_i) begin
        woken_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Message taken by the agent
  // ---------------------------------------------------------------------

  // The waits on the agent start when it takes the message that asks for the
  // answer: the DBIDResp, the Comp of a CleanUnique, or the last beat of the
  // data. A take of a message of an earlier flow of this tracker never
  // counts. Every such message is awaited until it is taken, so a message
  // still in the router is final: a Comp, which the top does not report, or
  // a line with no CompAck that carries I and ErrData. That line's request
  // was still outstanding when ours was sent, so the agent gave ours another
  // transaction ID.
  logic rsp_asks;
  logic data_asks;
  logic rsp_take;
  logic rdat_take;
  logic take_now;

  assign rsp_asks = decision.want_wdat || (decision.send_comp && decision.expect_ack);
  assign data_asks = decision.expect_ack && !decision.send_comp;
  assign rsp_take = rsp_taken_i.valid && (rsp_taken_i.tracker == tracker_id_t'(INDEX));
  assign rdat_take = rdat_taken_i.valid && !rdat_taken_i.stash
      && (rdat_taken_i.tracker == tracker_id_t'(INDEX)) && (rdat_taken_i.txn_id == request.txn_id);
  assign take_now = in_flow && ((rsp_asks && rsp_take) || (data_asks && rdat_take));

  assign take_wait_o = (ack_open_o || |wdat_open_o) && !flags_q.message_taken;

  // ---------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------

  // A lower timeout written during a wait ends it at once, so the compare is
  // not an equality
  logic expired;

  assign expired = waiting && (timeout_i != '0) && (timer_q >= timeout_i);
  assign stash_expired_o = stash_waiting_i && (timeout_i != '0) && (timer_q >= timeout_i);

  // Our own data for the requester, told apart from a line an earlier flow of
  // this tracker left in the queue by the agent and transaction ID, which the
  // agent cannot reuse before that line has reached it
  logic own_data_queued;

  assign own_data_queued = data_queued_i && (data_queued_data_i.agent == request.agent)
      && (data_queued_data_i.txn_id == request.txn_id);

  // Final directory entry
  logic hit_answered;
  logic fill_failed;
  logic atomic_unchanged;
  logic wdat_missing;
  logic clean_settles;

  // The final entry of a hit depends on the snoop answers. A stash or atomic
  // already wrote an entry with no holders.
  assign hit_answered = snoop_done_i && decision.hit_snoop && !decision.stash && !decision.atomic;

  // A fill that memory failed is taken out of the directory
  assign fill_failed = mem_done_i && mem_error_i && decision.fill;

  // An atomic on an uncorrectable array copy changes no data, so the line
  // keeps its old Clean or Dirty state, now with no holder
  assign atomic_unchanged = write_issued_i && decision.atomic && !decision.miss && linebuf_error_q;

  // Write data that never came: the line keeps its data and state, and only
  // the writer's bit and ownership go. A stash's fill holds no data at all
  // and is taken out again. An atomic writes its line unchanged.
  assign wdat_missing = expired && decision.want_wdat && !decision.atomic;

  // A clean operation settles after its memory write: Clean when memory took
  // the data, still Dirty when the write failed, gone for CleanInvalid
  // whatever happened
  assign clean_settles = in_flow && decision.clean && !flags_q.settled && snoops_settled
      && (!flags_q.snoop_dirty || flags_q.write_done)
      && (!clean_write || flags_q.wb_done || wb_done_i);

  // Flags start from the lookup's result: a hit whose data the tag pipe
  // already read counts as answered, and a refused request still owes its
  // record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
    end else if (take_decision) begin
      flags_q <= '{
          response_queued: !result_error && result_data_i.hit && result_data_i.action.read_array,
          protocol: refused,
          default: 1'b0
      };
    end else begin
      if (snoop_issued_i) begin
        flags_q.snoop_sent <= 1'b1;
      end
      if (snoop_done_i) begin
        flags_q.snoop_done  <= 1'b1;
        flags_q.snoop_dirty <= snoop_done_data_i.dirty;
      end
      if (mem_issued_i) begin
        flags_q.mem_sent <= 1'b1;
      end
      if (mem_done_i) begin
        flags_q.mem_done  <= 1'b1;
        flags_q.mem_error <= mem_error_i;
      end
      if (read_issued_i) begin
        flags_q.read_sent <= 1'b1;
        if (!victim_read_needed) begin
          flags_q.response_queued <= 1'b1;
        end
      end
      if (read_accepted_i) begin
        flags_q.read_accepted <= 1'b1;
      end
      if (own_data_queued && in_flow) begin
        flags_q.data_queued <= 1'b1;
      end
      if (write_issued_i) begin
        flags_q.write_sent <= 1'b1;
        if (write_respond) begin
          flags_q.response_queued <= 1'b1;
        end
      end
      if (write_done_i) begin
        flags_q.write_done <= 1'b1;
      end
      if (rsp_issued_i) begin
        if (dbid_request) begin
          flags_q.dbid_sent <= 1'b1;
        end else begin
          flags_q.rsp_sent <= 1'b1;
        end
      end
      if (rsp_request_o) begin
        flags_q.response_queued <= 1'b1;
      end
      if (commit_issued_i) begin
        flags_q.commit_sent <= 1'b1;
      end
      if (pass_issued_i && pass_complete_o) begin
        flags_q.complete_sent <= 1'b1;
      end
      if (complete_result) begin
        if (result_data_i.outcome == OutcomeDone) begin
          flags_q.complete_done <= 1'b1;
        end else begin
          flags_q.complete_sent <= 1'b0;
        end
      end
      if (ack_i) begin
        flags_q.ack_done <= 1'b1;
      end
      if (take_now) begin
        flags_q.message_taken <= 1'b1;
      end
      if (expired) begin
        flags_q.timed_out <= 1'b1;
      end
      if (record_issued_i) begin
        flags_q.recorded <= 1'b1;
      end
      if (retire_issued_i) begin
        flags_q.retire_sent <= 1'b1;
      end
      if (wb_request_issued_i) begin
        flags_q.wb_requested <= 1'b1;
      end
      if (wb_granted_i) begin
        flags_q.wb_taken <= 1'b1;
      end
      if (wb_done_i) begin
        flags_q.wb_done  <= 1'b1;
        flags_q.wb_error <= wb_error_i;
      end

      // Steps that change the final directory entry ask for a completion pass
      if (hit_answered) begin
        flags_q.complete_needed <= !decision.clean && (snoop_done_data_i.dirty
            || |(decision.snoop_mask & ~snoop_done_data_i.kept & update_q.core_valid));
      end
      if (stash_accept_i || fill_failed || atomic_unchanged || wdat_missing || clean_settles) begin
        flags_q.complete_needed <= 1'b1;
      end
      if (clean_settles) begin
        flags_q.settled <= 1'b1;
      end
      if (fill_failed || (wdat_missing && decision.fill)
          || (clean_settles && request.opcode == OpCleanInvalid)) begin
        flags_q.invalidated <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q <= '0;
      previous_state_q <= LlcInvalid;
      victim_wb_id_q <= '0;
      timer_q <= '0;
    end else if (take_decision) begin
      update_q <= '{
          state: result_data_i.action.new_entry.state,
          core_valid: result_data_i.action.new_entry.core_valid,
          owner_valid: result_data_i.action.new_entry.owner_valid,
          owner: result_data_i.action.new_entry.owner
      };
      if (request.maint) begin
        update_q <= '{
            state: maint_entry.state,
            core_valid: maint_entry.core_valid,
            owner_valid: maint_entry.owner_valid,
            owner: maint_entry.owner
        };
      end
      previous_state_q <= result_data_i.old_entry.state;
      victim_wb_id_q <= result_data_i.victim_wb ? result_data_i.victim_wb_id : '0;
      timer_q <= '0;
    end else begin
      // The stash target takes the line: it becomes the only holder and
      // owner once the CompAck is in
      if (stash_accept_i) begin
        update_q <= '{
            state: LlcDirty,
            core_valid: core_vec_t'(1) << request.target,
            owner_valid: 1'b1,
            owner: request.target
        };
      end
      if (hit_answered) begin
        update_q.core_valid <= update_q.core_valid
            & ~(decision.snoop_mask & ~snoop_done_data_i.kept);
        if (snoop_done_data_i.dirty) begin
          update_q.state <= LlcDirty;
        end
      end
      if (fill_failed) begin
        update_q <= '{state: LlcInvalid, core_valid: '0, owner_valid: 1'b0, owner: '0};
      end
      if (atomic_unchanged) begin
        update_q.state <= previous_state_q;
      end
      if (wdat_missing) begin
        update_q.state <= previous_state_q;
        if (decision.fill) begin
          update_q <= '{state: LlcInvalid, core_valid: '0, owner_valid: 1'b0, owner: '0};
        end
      end
      if (clean_settles) begin
        update_q.owner_valid <= 1'b0;
        if (clean_write) begin
          update_q.state <= (wb_done_i ? wb_error_i : flags_q.wb_error) ? LlcDirty : LlcClean;
        end else begin
          update_q.state <= previous_state_q;
        end
        if (request.opcode == OpCleanInvalid) begin
          update_q.state <= LlcInvalid;
          update_q.core_valid <= '0;
        end
      end
      if (wb_granted_i) begin
        victim_wb_id_q <= wb_granted_id_i;
      end
      timer_q <= (waiting || stash_waiting_i) ? timer_q + 16'd1 : '0;
      // The take is reported a cycle after the handshake, so a wait starts
      // at 1 to count the cycle of the register
      if (take_now || stash_taken_i) begin
        timer_q <= 16'd1;
      end
    end
  end

  // Line buffer beats and the operand, cleared when the tracker is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_q <= '0;
      operand_q <= 1'b0;
      linebuf_error_q <= 1'b0;
    end else if (alloc_i) begin
      beats_q <= '0;
      operand_q <= 1'b0;
      linebuf_error_q <= 1'b0;
    end else begin
      if (linebuf_write_i) begin
        beats_q[linebuf_beat_i] <= 1'b1;
        linebuf_error_q <= linebuf_error_q || linebuf_error_i;
      end
      if (operand_write_i) begin
        operand_q <= 1'b1;
      end
    end
  end

  // Answers a timed-out wait still owes. They keep the tracker from being
  // taken again, so a late one can never pass for the answer of a new
  // request; only reset forgives them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdat_owed_q <= '0;
      ack_owed_q  <= 1'b0;
    end else begin
      // An operand taken in the cycle the wait ends owes nothing. A beat taken
      // then lands in the next cycle, maybe beside the other beat coming late,
      // so both clear their debt.
      if (expired && |wdat_open_o) begin
        wdat_owed_q <= wdat_open_o & ~(linebuf_write_i ? 2'(1) << linebuf_beat_i : 2'b00)
            & ~{1'b0, operand_write_i};
      end else begin
        if (wdat_late_i) begin
          wdat_owed_q[wdat_late_beat_i] <= 1'b0;
        end
        if (linebuf_write_i && !decision.atomic) begin
          wdat_owed_q[linebuf_beat_i] <= 1'b0;
        end
      end
      // A CompAck in the cycle the wait ends is taken and owes nothing
      if (expired && ack_open_o && !ack_i) begin
        ack_owed_q <= 1'b1;
      end else if (ack_late_i) begin
        ack_owed_q <= 1'b0;
      end
    end
  end

  // Fields the flows of this tracker do not read
  logic unused_inputs;
  assign unused_inputs = ^{alloc_data_i, result_data_i, snoop_done_data_i, maint_entry,
                           data_queued_data_i};

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------

  `SMN_ASSERT(AllocWhenFree, alloc_i |-> state_q == StIdle)
  `SMN_ASSERT(LookupResultExpected, lookup_result |-> state_q == StLookup)
  `SMN_ASSERT(CompleteResultExpected,
              complete_result |-> in_flow && flags_q.complete_sent && !flags_q.complete_done)
  `SMN_ASSERT(CompleteNeverParks,
              complete_result |-> result_data_i.outcome inside {OutcomeDone, OutcomeReplay})
  `SMN_ASSERT(WakeWhenWaiting, wake_i |-> state_q inside {StLookup, StParked})
  `SMN_ASSERT(PassIssuedWhenAsked, pass_issued_i |-> pass_request_o)
  `SMN_ASSERT(ReleaseIssuedWhenAsked, release_issued_i |-> release_request_o)
  `SMN_ASSERT(RetireIssuedWhenAsked, retire_issued_i |-> retire_request_o)
  `SMN_ASSERT(SnoopIssuedWhenAsked, snoop_issued_i |-> snoop_request_o)
  `SMN_ASSERT(MemIssuedWhenAsked, mem_issued_i |-> mem_request_o)
  `SMN_ASSERT(ReadIssuedWhenAsked, read_issued_i |-> read_request_o)
  `SMN_ASSERT(WriteIssuedWhenAsked, write_issued_i |-> write_request_o)
  `SMN_ASSERT(RspIssuedWhenAsked, rsp_issued_i |-> rsp_request_o)
  `SMN_ASSERT(CommitIssuedWhenAsked, commit_issued_i |-> commit_request_o)
  `SMN_ASSERT(RecordIssuedWhenAsked, record_issued_i |-> record_request_o)
  `SMN_ASSERT(WbIssuedWhenAsked, wb_request_issued_i |-> wb_request_o)
  `SMN_ASSERT(WbGrantedOnce, wb_granted_i |-> flags_q.wb_requested && !flags_q.wb_taken)
  `SMN_ASSERT(WbDoneExpected,
              wb_done_i |-> flags_q.wb_taken && flags_q.commit_sent && !flags_q.wb_done)
  `SMN_ASSERT(SnoopDoneExpected,
              snoop_done_i |-> in_flow && flags_q.snoop_sent && !flags_q.snoop_done)
  `SMN_ASSERT(MemDoneExpected, mem_done_i |-> in_flow && flags_q.mem_sent && !flags_q.mem_done)
  `SMN_ASSERT(
      WriteDoneExpected,
      write_done_i |-> in_flow && (flags_q.write_sent || scrub_read_q) && !flags_q.write_done)
  `SMN_ASSERT(ReadAcceptedOnce, read_accepted_i |-> flags_q.read_sent && !flags_q.read_accepted)
  `SMN_ASSERT(AckWhenOpen, ack_i |-> ack_open_o)
  `SMN_ASSERT(OperandWhenOpen, operand_write_i |-> wdat_open_o[0] && decision.atomic)
  `SMN_ASSERT(LinebufWriteInLife, linebuf_write_i |-> !(state_q inside {StIdle, StDrain, StOwed}))
  `SMN_ASSERT(MarkedPassOnly, pass_request_o && request.illegal |-> !pass_complete_o)
  `SMN_ASSERT(OneRecord, !(flags_q.timed_out && flags_q.protocol))
  `SMN_ASSERT(LateOnlyWhenOwed, wdat_late_i |-> wdat_owed_q[wdat_late_beat_i])
  `SMN_ASSERT(LateAckOnlyWhenOwed, ack_late_i |-> ack_owed_q)
  `SMN_ASSERT(AcceptOnlyOffered, stash_accept_i |-> offer_valid_o)
  `SMN_ASSERT(StashWaitAlone, stash_waiting_i |-> !waiting && offer_valid_o)
  `SMN_ASSERT(OwnDataAfterLookup, own_data_queued |-> state_q != StLookup)
  `SMN_ASSERT(RspTakenWhenSent, rsp_asks && rsp_take |-> !in_flow || flags_q.response_queued)
  `SMN_ASSERT(DataTakenWhenQueued,
              data_asks && rdat_take |-> in_flow && flags_q.data_queued && !flags_q.message_taken)
  `SMN_ASSERT(NoTimeoutUntaken, expired |-> flags_q.message_taken)
  `SMN_COVER(CleanWriteFailed, wb_done_i && wb_error_i)
  `SMN_COVER(DrainAfterRelease, state_q == StDrain && !retire_request_o)
  `SMN_COVER(OwedAfterRetire, state_q == StOwed)

`ifndef SYNTHESIS
  // Retirement bound. A tracker holds its line for at most hold_bound cycles:
  // two passes, a memory read and write, five agent waits capped by the
  // timeout, an array write, and the shared ports' round robin. It retires
  // within retire_bound of its allocation, behind at most every other tracker
  // and every writeback entry. A final Comp that waits on the agent's ready
  // after the release is the agent's own time and is not counted. Nor is the
  // time a message that asks for an answer waits to be taken: ours or our
  // snoops' for the hold, any tracker's of the slice for the retirement,
  // since we may be waiting behind that tracker's line.
  localparam longint Trackers = longint'(TRACKERS);
  localparam longint Entries = longint'(WbEntries);
  localparam longint PassWait = 5 * Trackers;
  localparam longint PortWait = 6 * Trackers;
  localparam longint EntryHold = longint'(WRITE_CYCLES) + 2 * Entries;

  longint hold_cycles;
  longint life_cycles;
  longint hold_bound;
  longint retire_bound;

  assign hold_bound = 2 * (6 + PassWait) + longint'(READ_CYCLES) + longint'(WRITE_CYCLES)
      + 5 * (longint'(timeout_i) + 2) + longint'(ARRAY_WAIT) + PortWait + 8;
  assign retire_bound = Trackers * hold_bound + Entries * EntryHold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_cycles <= 0;
      life_cycles <= 0;
    end else begin
      if (!(state_q inside {StFlow, StRelease})) begin
        hold_cycles <= 0;
      end else if (!(take_wait_o || held_i)) begin
        hold_cycles <= hold_cycles + 1;
      end
      if (!(state_q inside {StLookup, StParked, StRetry, StFlow, StRelease})) begin
        life_cycles <= 0;
      end else if (!slice_held_i) begin
        life_cycles <= life_cycles + 1;
      end
    end
  end

  `SMN_ASSERT(HoldBound, hold_cycles <= hold_bound)
  `SMN_ASSERT(RetireBound, life_cycles <= retire_bound)
`endif

endmodule
