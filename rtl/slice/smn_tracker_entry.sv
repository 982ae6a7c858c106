// One transaction tracker
//
// A tracker holds one request from allocation to the release of its line
// locks. After its lookup pass it keeps a set of facts (what was decided, what
// has been sent, what has come back) and derives from them each cycle which
// message, array access or pass it may ask for next. It releases once every
// message has been sent and answered, every array write is done and no snoop
// is outstanding.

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

    // Line buffer beats in
    input  logic       linebuf_write_i,
    input  logic       linebuf_beat_i,
    input  logic       linebuf_error_i,
    output logic [1:0] wdat_open_o,
    output logic       wdat_operand_o,
    input  logic       operand_write_i,

    // CompAck, from the requester or the stash target
    output logic      ack_open_o,
    output agent_id_t ack_agent_o,
    input  logic      ack_i,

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

  localparam tracker_id_t Self = tracker_id_t'(INDEX);
  localparam handle_t OwnHandle = '{snoop: 1'b0, tracker: Self};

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

  state_e state_q, state_d;

  // Request
  logic                maint_q;
  maint_req_t          maint_req_q;
  logic                illegal_q;
  opcode_e             opcode_q;
  line_addr_t          line_q;
  agent_id_t           agent_q;
  class_id_t           cls_q;
  txn_id_t             txn_id_q;
  atomic_op_e          atomic_op_q;
  atomic_size_e        atomic_size_q;
  logic         [ 5:0] offset_q;
  core_id_t            target_q;
  set_t                set_q;
  way_t                way_q;
  logic                woken_q;

  // Decision of the lookup pass
  logic                keep_way_q;
  logic                hit_q;
  logic                miss_q;
  logic                fill_q;
  logic                hit_snoop_q;
  snp_kind_e           snoop_kind_q;
  core_vec_t           snoop_mask_q;
  logic                want_wdat_q;
  logic                send_comp_q;
  logic                expect_ack_q;
  logic                stash_q;
  logic                atomic_q;
  logic                clean_q;
  resp_err_e           err_q;
  priv_state_e         grant_q;

  // Victim
  logic                victim_valid_q;
  line_addr_t          victim_line_q;
  core_vec_t           victim_holders_q;
  logic                victim_dirty_q;
  logic                victim_wb_q;
  wb_id_t              victim_wb_id_q;

  // Progress
  logic                response_queued_q;
  logic                snoop_sent_q;
  logic                snoop_done_q;
  logic                snoop_dirty_q;
  logic                complete_needed_q;
  llc_state_e          previous_state_q;
  way_update_t         update_q;
  logic                mem_sent_q;
  logic                mem_done_q;
  logic                mem_error_q;
  logic         [ 1:0] beats_q;
  logic                operand_q;
  logic                linebuf_error_q;
  logic                read_sent_q;
  logic                read_accepted_q;
  logic                write_sent_q;
  logic                write_done_q;
  logic                dbid_sent_q;
  logic                rsp_sent_q;
  logic                commit_sent_q;
  logic                complete_sent_q;
  logic                complete_done_q;
  logic                ack_done_q;
  logic                timed_out_q;
  logic                protocol_q;
  logic                recorded_q;
  logic         [15:0] timer_q;
  logic                invalidated_q;
  logic                retire_sent_q;

  // Stash offer
  logic                offer_sent_q;
  logic                offer_done_q;
  logic                accepted_q;
  logic                offer_write_sent_q;
  logic                offer_write_done_q;

  // Memory write of a clean operation
  logic                wb_requested_q;
  logic                wb_taken_q;
  logic                wb_done_q;
  logic                wb_error_q;
  logic                settled_q;

  // Debts after a timeout
  logic         [ 1:0] wdat_owed_q;
  logic                ack_owed_q;

  // ---------------------------------------------------------------------
  // What the facts allow
  // ---------------------------------------------------------------------

  logic                in_flow;
  logic                victim_snoop;
  logic                need_snoop;
  logic                snoops_settled;
  logic                victim_llc_dirty;
  logic                victim_read_needed;
  logic                victim_settled;
  logic                fill_ready;
  logic                line_complete;
  logic                hit_data;
  logic                hit_read_needed;
  logic                atomic_read_needed;
  logic                clean_write;
  logic                clean_read_needed;
  logic                read_needed;
  logic                write_needed;
  logic                write_ready;
  logic                write_to_array;
  logic                write_respond;
  logic                comp_needed;
  logic                comp_ready;
  logic                rsp_queued;
  logic                offer_needed;
  logic                offer_ready;
  logic                offer_write_needed;
  logic                commit_needed;
  logic                commit_ready;
  logic                complete_needed;
  logic                wdat_complete;
  logic                ack_needed;
  logic                record_needed;
  logic                done;

  // Scrub step
  logic                scrub_step;
  logic                scrub_read_q;
  logic                scrub_settled;

  // A step that found its way valid and unlocked sends the line through the
  // data controller, which corrects it, writes it back if needed and then
  // reports a write completion for this tracker. Any other step ends at once.
  // Its retirement goes out as a request's, which the arbiter counts for no
  // agent because the tracker was taken for maintenance, so the flush engine
  // never sees it.
  assign scrub_step = maint_q && (maint_req_q.kind == MaintScrub);
  assign scrub_settled = !scrub_read_q || write_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_read_q <= 1'b0;
    end else if (state_q == StLookup && result_i) begin
      scrub_read_q <= scrub_step && (result_data_i.outcome == OutcomeDone) && result_data_i.hit;
    end
  end

  `SMN_ASSERT(
      ScrubNeverWaits,
      state_q == StLookup && result_i && scrub_step |-> result_data_i.outcome == OutcomeDone)
  `SMN_ASSERT(ScrubDoneAfterRead, write_done_i && scrub_read_q |-> read_sent_q && !write_done_q)

  assign in_flow = (state_q == StFlow);

  assign victim_snoop = fill_q && victim_valid_q && |victim_holders_q;
  assign need_snoop = hit_snoop_q || victim_snoop;
  assign snoops_settled = !need_snoop || snoop_done_q;
  assign victim_llc_dirty = fill_q && victim_valid_q && victim_dirty_q;

  // Dirty snoop data of the victim wins over the array copy
  assign victim_read_needed = victim_llc_dirty
      && (!victim_snoop || (snoop_done_q && !snoop_dirty_q));
  assign victim_settled = !victim_llc_dirty || read_accepted_q || (snoop_done_q && snoop_dirty_q);

  assign line_complete = (beats_q == 2'b11);
  assign fill_ready = mem_done_q && (mem_error_q || line_complete);

  // A read hit whose owner was snooped gets the array copy when no newer
  // data came; an atomic hit reads the array into its line buffer the same way
  assign hit_data = hit_snoop_q && !send_comp_q && !want_wdat_q && !clean_q;
  assign hit_read_needed = hit_data && snoop_done_q && !snoop_dirty_q;
  assign atomic_read_needed = atomic_q && hit_q && snoops_settled && !snoop_dirty_q;

  // A clean operation writes memory when the line was Dirty or the owner
  // sent data. The array gets the owner's data first, and the writeback
  // entry is then filled from the array.
  assign clean_write = clean_q && snoops_settled && (previous_state_q == LlcDirty || snoop_dirty_q);
  assign clean_read_needed = clean_write && wb_taken_q && (!snoop_dirty_q || write_done_q);

  assign read_needed = victim_read_needed || hit_read_needed || atomic_read_needed
      || clean_read_needed || scrub_read_q;

  // The fill waits for the victim's array copy to be read first
  always_comb begin
    write_needed = 1'b0;
    write_ready  = 1'b0;
    if (atomic_q) begin
      write_needed = 1'b1;
      write_ready  = (operand_q || timed_out_q)
          && (miss_q ? (fill_ready && victim_settled) : (snoops_settled && line_complete));
    end else if (miss_q) begin
      write_needed = 1'b1;
      write_ready  = fill_ready && victim_settled;
    end else if (stash_q) begin
      write_needed = line_complete && !timed_out_q;
      write_ready  = snoops_settled && victim_settled;
    end else if (hit_snoop_q) begin
      write_needed = snoop_done_q && snoop_dirty_q;
      write_ready  = 1'b1;
    end else if (want_wdat_q) begin
      write_needed = line_complete && !timed_out_q;
      write_ready  = 1'b1;
    end
  end

  // An atomic with nothing worth keeping writes nothing: its line failed, or
  // the operand timed out on a line no newer than the array
  always_comb begin
    write_to_array = !(miss_q && mem_error_q);
    if (atomic_q) begin
      write_to_array = !(linebuf_error_q || (miss_q && mem_error_q))
          && !(timed_out_q && !miss_q && !snoop_dirty_q);
    end
  end
  assign write_respond = miss_q || hit_data || atomic_q;

  // RSP: DBIDResp first when write data is wanted, then a Comp. A WriteStash
  // gets its Comp once the line is in the array, a clean operation after its
  // memory write.
  assign comp_needed   = send_comp_q || stash_q;

  always_comb begin
    comp_ready = !hit_snoop_q || snoop_done_q;
    if (stash_q) begin
      comp_ready = dbid_sent_q && (write_done_q || timed_out_q);
    end else if (clean_q) begin
      comp_ready = settled_q;
    end
  end

  assign rsp_queued = (!want_wdat_q || dbid_sent_q) && (!comp_needed || rsp_sent_q
      || rsp_request_o);

  // The stash offer follows the Comp, and only a line the I/O agent wrote
  // is offered
  assign offer_needed = stash_q && !timed_out_q && rsp_sent_q && write_done_q;
  assign offer_ready = offer_needed && snoops_settled;
  assign offer_write_needed = offer_done_q && accepted_q;

  assign commit_needed = victim_wb_q || wb_taken_q;
  assign commit_ready = (!victim_snoop || snoop_done_q)
      && (!(victim_read_needed || wb_taken_q) || read_accepted_q);

  assign complete_needed = complete_needed_q;

  assign wdat_complete = !want_wdat_q || timed_out_q || (atomic_q ? operand_q : line_complete);

  assign ack_needed = stash_q ? (offer_done_q && accepted_q) : expect_ack_q;

  assign record_needed = timed_out_q || protocol_q;

  assign done = in_flow
      && (!need_snoop || snoop_done_q)
      && (!miss_q || mem_done_q)
      && (!read_needed || read_accepted_q)
      && (!write_needed || (write_sent_q && write_done_q))
      && wdat_complete
      && rsp_queued
      && (!commit_needed || commit_sent_q)
      && (!clean_q || settled_q)
      && (!stash_q || timed_out_q || offer_done_q)
      && (!offer_write_needed || (offer_write_sent_q && offer_write_done_q))
      && (!complete_needed || complete_done_q)
      && (!ack_needed || ack_done_q || timed_out_q)
      && (!record_needed || recorded_q)
      && scrub_settled;

  // ---------------------------------------------------------------------
  // Requests to the shared ports
  // ---------------------------------------------------------------------

  logic owed;

  assign owed = (wdat_owed_q != '0) || ack_owed_q || snoop_owed_i;

  assign free_o = (state_q == StIdle);
  assign agent_o = agent_q;

  assign pass_complete_o = in_flow && complete_needed && !complete_sent_q;
  assign pass_request_o = (state_q == StRetry) || pass_complete_o;

  always_comb begin
    pass_o = '0;
    pass_o.kind = pass_complete_o ? PassComplete : (maint_q ? PassMaint : PassLookup);
    pass_o.tracker = Self;
    pass_o.opcode = opcode_q;
    pass_o.line_addr = maint_q ? maint_req_q.line_addr : line_q;
    pass_o.set = set_q;
    pass_o.agent = agent_q;
    pass_o.cls = cls_q;
    pass_o.txn_id = txn_id_q;
    pass_o.illegal = illegal_q;
    pass_o.maint_kind = maint_req_q.kind;
    pass_o.way = maint_q ? maint_req_q.way : way_q;
    pass_o.update = update_q;
  end

  assign release_request_o = (state_q == StRelease);
  assign release_o = '{tracker: Self, keep_way: keep_way_q && !invalidated_q};

  // The final Comp may still wait on the agent's ready after the release. A
  // maintenance step counts against no agent and reports its end instead.
  assign retire_request_o = ((state_q == StRelease && release_issued_i) || state_q == StDrain)
      && (!comp_needed || rsp_sent_q) && !retire_sent_q;
  assign retire_maint_o = maint_q && !scrub_step;
  assign retire_error_o = wb_error_q;

  // One snoop slot per tracker: the hit's or victim's snoops, then the offer
  logic snoop_first;
  logic offer_request;

  assign snoop_first = need_snoop && !snoop_sent_q;
  assign offer_request = offer_ready && !offer_sent_q;
  assign snoop_request_o = in_flow && (snoop_first || offer_request);

  always_comb begin
    snoop_o = '0;
    snoop_o.tracker = Self;
    snoop_o.opcode = opcode_q;
    if (!snoop_first) begin
      snoop_o.kind = SnpStash;
      snoop_o.line_addr = line_q;
      snoop_o.cores = core_vec_t'(1) << target_q;
      snoop_o.sink = SinkDrop;
      snoop_o.wb_id = '0;
    end else if (victim_snoop) begin
      snoop_o.kind = SnpInvalidate;
      snoop_o.line_addr = victim_line_q;
      snoop_o.cores = victim_holders_q;
      snoop_o.sink = victim_wb_q ? SinkWriteback : SinkDrop;
      snoop_o.wb_id = victim_wb_id_q;
    end else begin
      snoop_o.kind = snoop_kind_q;
      snoop_o.line_addr = line_q;
      snoop_o.cores = snoop_mask_q;
      snoop_o.sink = stash_q ? SinkDrop : SinkLineBuffer;
      snoop_o.wb_id = '0;
    end
  end

  assign mem_request_o = in_flow && miss_q && !mem_sent_q;
  assign mem_o = '{tracker: Self, line_addr: line_q};

  // Header of the data that goes to the requester, or to the stash target
  rdat_header_t header;

  always_comb begin
    header = '0;
    header.agent = agent_q;
    header.txn_id = txn_id_q;
    header.handle = OwnHandle;
    header.state = (miss_q && mem_error_q) ? PrivI : grant_q;
    if (offer_write_needed) begin
      header.agent  = agent_id_t'(target_q);
      header.txn_id = '0;
      header.state  = PrivE;
      header.stash  = 1'b1;
    end
  end

  assign read_request_o = in_flow && read_needed && !read_sent_q;

  always_comb begin
    read_o = '0;
    read_o.set = set_q;
    read_o.way = way_q;
    read_o.dest = DestResponse;
    if (victim_read_needed || clean_read_needed) begin
      read_o.dest = DestWriteback;
    end else if (atomic_q) begin
      read_o.dest = DestLineBuffer;
    end else if (scrub_read_q) begin
      read_o.dest = DestScrub;
    end
    read_o.tracker = Self;
    read_o.wb_id   = victim_wb_id_q;
    read_o.header  = header;
  end

  logic line_write;
  logic offer_write;

  assign line_write = write_needed && write_ready && !write_sent_q;
  assign offer_write = offer_write_needed && !offer_write_sent_q;
  assign write_request_o = in_flow && (line_write || offer_write);

  always_comb begin
    write_o = '0;
    write_o.set = set_q;
    write_o.way = way_q;
    write_o.tracker = Self;
    write_o.header = header;
    if (offer_write_needed) begin
      write_o.write   = 1'b0;
      write_o.respond = 1'b1;
    end else begin
      write_o.write   = write_to_array;
      write_o.respond = write_respond;
      write_o.error   = linebuf_error_q || (miss_q && mem_error_q);
      if (atomic_q) begin
        write_o.atomic = '{
            valid: 1'b1,
            protocol_error: timed_out_q,
            op: atomic_op_q,
            size: atomic_size_q,
            offset: offset_q
        };
      end
    end
  end

  // Each beat is taken once; a repeated beat is unexpected. An atomic's
  // operand is its only beat and does not go to the line buffer.
  assign wdat_open_o = {2{in_flow && want_wdat_q && response_queued_q && !timed_out_q}}
      & (atomic_q ? {1'b0, !operand_q} : ~beats_q);
  assign wdat_operand_o = atomic_q;
  assign ack_open_o = in_flow && ack_needed && !ack_done_q && !timed_out_q
      && (stash_q ? offer_write_sent_q : response_queued_q);
  assign ack_agent_o = stash_q ? agent_id_t'(target_q) : agent_q;

  assign wdat_owed_o = wdat_owed_q;
  assign ack_owed_o = ack_owed_q;

  logic dbid_request;

  assign dbid_request = want_wdat_q && !dbid_sent_q;
  assign rsp_request_o = (state_q inside {StFlow, StRelease, StDrain}) && (dbid_request
      || (comp_needed && comp_ready && !rsp_sent_q && !(want_wdat_q && !dbid_sent_q)));

  always_comb begin
    rsp_o = '0;
    rsp_o.agent = agent_q;
    rsp_o.rsp.kind = dbid_request ? RspDbidResp : RspComp;
    rsp_o.rsp.txn_id = txn_id_q;
    rsp_o.rsp.slice = slice_id_t'(SLICE_INDEX);
    rsp_o.rsp.handle = OwnHandle;
    rsp_o.rsp.state = dbid_request ? PrivI : grant_q;
    rsp_o.rsp.err = err_q;
    if (!dbid_request && wb_error_q) begin
      rsp_o.rsp.err = ErrWrite;
    end else if (!dbid_request && stash_q && timed_out_q) begin
      rsp_o.rsp.err = ErrProtocol;
    end
  end

  assign commit_request_o = in_flow && commit_needed && commit_ready && !commit_sent_q;
  assign commit_id_o = victim_wb_id_q;
  assign commit_drop_o = !((victim_snoop && snoop_dirty_q) || victim_read_needed
      || clean_read_needed);

  assign wb_request_o = in_flow && clean_write && !wb_requested_q;
  assign wb_o = '{tracker: Self, line_addr: line_q};

  assign record_request_o = in_flow && record_needed && !recorded_q;

  always_comb begin
    record_o = '0;
    record_o.valid = 1'b1;
    record_o.kind = protocol_q ? EvProtocol : EvTimeout;
    record_o.line_addr = line_q;
    record_o.agent = (stash_q && offer_write_sent_q) ? agent_id_t'(target_q) : agent_q;
    record_o.opcode = opcode_q;
  end

  // ---------------------------------------------------------------------
  // Flow state
  // ---------------------------------------------------------------------

  logic lookup_result;
  logic complete_result;
  logic waiting;
  logic expired;

  assign lookup_result = result_i && (result_data_i.kind != PassComplete);
  assign complete_result = result_i && (result_data_i.kind == PassComplete);

  // Timer of the agent waits, CompAck or WDAT, which never overlap
  assign waiting = ack_open_o || |wdat_open_o;
  // A lower timeout written during a wait ends it at once, so the compare is
  // not an equality
  assign expired = waiting && (timeout_i != '0) && (timer_q >= timeout_i);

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
        if (retire_sent_q || retire_issued_i) begin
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

  // Decision, loaded when the lookup pass is done
  logic take_decision;
  logic result_error;

  assign take_decision = (state_q == StLookup) && lookup_result
      && (result_data_i.outcome inside {OutcomeDone, OutcomeError});
  assign result_error = (result_data_i.outcome == OutcomeError) || result_data_i.action.error;

  // Illegal requests are answered with ErrProtocol and logged
  logic       refused;

  // A maintenance step is a CleanShared or CleanInvalid of the line it finds,
  // decided here from the way's entry because there is no requester
  dir_entry_t maint_entry;
  logic       maint_flush;
  logic       maint_shared;
  logic       maint_hit;
  logic       maint_snoop;
  core_vec_t  maint_mask;

  assign maint_entry = result_data_i.old_entry;
  assign maint_flush = maint_q && (maint_req_q.kind == MaintFlushWay);
  assign maint_shared = (maint_req_q.kind == MaintCleanShared);
  assign maint_hit = !scrub_step && (maint_flush ? (maint_entry.state != LlcInvalid)
      : result_data_i.hit);
  assign maint_snoop = maint_shared ? maint_entry.owner_valid : (maint_entry.core_valid != '0);
  assign maint_mask = maint_shared ? (core_vec_t'(1) << maint_entry.owner) : maint_entry.core_valid;

  assign refused = !maint_q && result_data_i.action.error
      && (result_data_i.action.err == ErrProtocol);

  // A core port must carry its own core ID, and an atomic must name a
  // defined operation on an address aligned to its size. The pass does not
  // hold these fields, so we check them here and mark every pass of the
  // request, and the directory decision refuses a marked pass.
  req_t alloc_req;
  logic wrong_core;
  logic bad_atomic;

  assign alloc_req = alloc_data_i.request.req;
  assign wrong_core = (alloc_data_i.request.agent < AgentW'(NumCores))
      && (alloc_req.core_id != alloc_data_i.request.agent[CoreW-1:0]);
  assign bad_atomic = (alloc_req.opcode == OpAtomic) && ((alloc_req.atomic_op > AtomicUmin)
      || (alloc_req.addr[1:0] != 2'b00)
      || (alloc_req.atomic_size == AtomicSize64 && alloc_req.addr[2]));

  // Request, kept for the tracker's life
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_q <= 1'b0;
      maint_req_q <= '0;
      illegal_q <= 1'b0;
      opcode_q <= OpReadShared;
      line_q <= '0;
      agent_q <= '0;
      cls_q <= '0;
      txn_id_q <= '0;
      atomic_op_q <= AtomicAdd;
      atomic_size_q <= AtomicSize32;
      offset_q <= '0;
      target_q <= '0;
      set_q <= '0;
      way_q <= '0;
    end else begin
      if (alloc_i) begin
        maint_q <= alloc_data_i.maint;
        maint_req_q <= alloc_data_i.maint_req;
        illegal_q <= !alloc_data_i.maint && (wrong_core || bad_atomic);
        opcode_q <= alloc_req.opcode;
        line_q <= alloc_req.addr[AddrW-1:LineOffsetW];
        if (alloc_data_i.maint) begin
          opcode_q <= (alloc_data_i.maint_req.kind == MaintCleanShared) ? OpCleanShared
              : OpCleanInvalid;
          line_q <= alloc_data_i.maint_req.line_addr;
        end
        agent_q <= alloc_data_i.request.agent;
        cls_q <= alloc_req.cls;
        txn_id_q <= alloc_req.txn_id;
        atomic_op_q <= alloc_req.atomic_op;
        atomic_size_q <= alloc_req.atomic_size;
        offset_q <= alloc_req.addr[LineOffsetW-1:0];
        target_q <= alloc_req.stash_target;
      end
      if (lookup_result) begin
        set_q <= result_data_i.set;
        way_q <= result_data_i.way;
      end
      // A flush of one way learns its line from the tag it finds there
      if (take_decision && maint_flush) begin
        line_q <= result_data_i.victim_line;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_way_q <= 1'b0;
      hit_q <= 1'b0;
      miss_q <= 1'b0;
      fill_q <= 1'b0;
      hit_snoop_q <= 1'b0;
      snoop_kind_q <= SnpInvalidate;
      snoop_mask_q <= '0;
      want_wdat_q <= 1'b0;
      send_comp_q <= 1'b0;
      expect_ack_q <= 1'b0;
      stash_q <= 1'b0;
      atomic_q <= 1'b0;
      clean_q <= 1'b0;
      err_q <= ErrNone;
      grant_q <= PrivI;
      victim_valid_q <= 1'b0;
      victim_line_q <= '0;
      victim_holders_q <= '0;
      victim_dirty_q <= 1'b0;
      victim_wb_q <= 1'b0;
    end else if (take_decision) begin
      keep_way_q <= (result_data_i.outcome == OutcomeDone)
          && (result_data_i.hit || result_data_i.action.allocate);
      hit_q <= 1'b0;
      miss_q <= 1'b0;
      fill_q <= 1'b0;
      hit_snoop_q <= 1'b0;
      snoop_kind_q <= result_data_i.action.snoop_kind;
      snoop_mask_q <= '0;
      want_wdat_q <= 1'b0;
      send_comp_q <= 1'b1;
      expect_ack_q <= 1'b0;
      stash_q <= 1'b0;
      atomic_q <= 1'b0;
      clean_q <= 1'b0;
      err_q <= result_data_i.action.error ? result_data_i.action.err : ErrTag;
      grant_q <= PrivI;
      victim_valid_q <= 1'b0;
      victim_line_q <= result_data_i.victim_line;
      victim_holders_q <= result_data_i.victim_entry.core_valid;
      victim_dirty_q <= (result_data_i.victim_entry.state == LlcDirty);
      victim_wb_q <= 1'b0;
      if (result_data_i.kind == PassMaint) begin
        send_comp_q <= 1'b0;
        err_q <= ErrNone;
        if (result_data_i.outcome == OutcomeDone && maint_hit) begin
          hit_q <= 1'b1;
          clean_q <= 1'b1;
          hit_snoop_q <= maint_snoop;
          snoop_kind_q <= maint_shared ? SnpShared : SnpInvalidate;
          snoop_mask_q <= maint_mask;
        end
      end else if (!result_error) begin
        hit_q <= result_data_i.hit;
        miss_q <= !result_data_i.hit && result_data_i.action.read_memory;
        fill_q <= result_data_i.action.allocate;
        hit_snoop_q <= result_data_i.hit && result_data_i.action.snoop;
        snoop_mask_q <= result_data_i.action.snoop_mask;
        want_wdat_q <= result_data_i.action.want_wdat;
        send_comp_q <= result_data_i.action.send_comp;
        expect_ack_q <= result_data_i.action.expect_ack;
        stash_q <= (opcode_q == OpWriteStash);
        atomic_q <= (opcode_q == OpAtomic);
        clean_q <= result_data_i.action.write_memory;
        err_q <= ErrNone;
        grant_q <= result_data_i.action.grant;
        victim_valid_q <= result_data_i.action.allocate && result_data_i.victim_valid;
        victim_wb_q <= result_data_i.action.allocate && result_data_i.victim_valid
            && result_data_i.victim_wb;
      end
    end
  end

  // Progress
  logic start;
  logic offer_phase;

  assign start = take_decision;
  assign offer_phase = offer_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_queued_q <= 1'b0;
      snoop_sent_q <= 1'b0;
      snoop_done_q <= 1'b0;
      snoop_dirty_q <= 1'b0;
      complete_needed_q <= 1'b0;
      update_q <= '0;
      previous_state_q <= LlcInvalid;
      mem_sent_q <= 1'b0;
      mem_done_q <= 1'b0;
      mem_error_q <= 1'b0;
      read_sent_q <= 1'b0;
      read_accepted_q <= 1'b0;
      write_sent_q <= 1'b0;
      write_done_q <= 1'b0;
      dbid_sent_q <= 1'b0;
      rsp_sent_q <= 1'b0;
      commit_sent_q <= 1'b0;
      complete_sent_q <= 1'b0;
      complete_done_q <= 1'b0;
      ack_done_q <= 1'b0;
      timed_out_q <= 1'b0;
      protocol_q <= 1'b0;
      recorded_q <= 1'b0;
      timer_q <= '0;
      invalidated_q <= 1'b0;
      retire_sent_q <= 1'b0;
      offer_sent_q <= 1'b0;
      offer_done_q <= 1'b0;
      accepted_q <= 1'b0;
      offer_write_sent_q <= 1'b0;
      offer_write_done_q <= 1'b0;
      wb_requested_q <= 1'b0;
      wb_taken_q <= 1'b0;
      wb_done_q <= 1'b0;
      wb_error_q <= 1'b0;
      settled_q <= 1'b0;
      victim_wb_id_q <= '0;
    end else if (start) begin
      // A hit whose data the tag pipe already read counts as answered
      response_queued_q <= !result_error && result_data_i.hit && result_data_i.action.read_array;
      snoop_sent_q <= 1'b0;
      snoop_done_q <= 1'b0;
      snoop_dirty_q <= 1'b0;
      previous_state_q <= result_data_i.old_entry.state;
      complete_needed_q <= 1'b0;
      update_q <= '{
          state: result_data_i.action.new_entry.state,
          core_valid: result_data_i.action.new_entry.core_valid,
          owner_valid: result_data_i.action.new_entry.owner_valid,
          owner: result_data_i.action.new_entry.owner
      };
      if (maint_q) begin
        update_q <= '{
            state: maint_entry.state,
            core_valid: maint_entry.core_valid,
            owner_valid: maint_entry.owner_valid,
            owner: maint_entry.owner
        };
      end
      mem_sent_q <= 1'b0;
      mem_done_q <= 1'b0;
      mem_error_q <= 1'b0;
      read_sent_q <= 1'b0;
      read_accepted_q <= 1'b0;
      write_sent_q <= 1'b0;
      write_done_q <= 1'b0;
      dbid_sent_q <= 1'b0;
      rsp_sent_q <= 1'b0;
      commit_sent_q <= 1'b0;
      complete_sent_q <= 1'b0;
      complete_done_q <= 1'b0;
      ack_done_q <= 1'b0;
      timed_out_q <= 1'b0;
      protocol_q <= refused;
      recorded_q <= 1'b0;
      timer_q <= '0;
      invalidated_q <= 1'b0;
      retire_sent_q <= 1'b0;
      offer_sent_q <= 1'b0;
      offer_done_q <= 1'b0;
      accepted_q <= 1'b0;
      offer_write_sent_q <= 1'b0;
      offer_write_done_q <= 1'b0;
      wb_requested_q <= 1'b0;
      wb_taken_q <= 1'b0;
      wb_done_q <= 1'b0;
      wb_error_q <= 1'b0;
      settled_q <= 1'b0;
      victim_wb_id_q <= result_data_i.victim_wb ? result_data_i.victim_wb_id : '0;
    end else begin
      if (snoop_issued_i) begin
        if (snoop_first) begin
          snoop_sent_q <= 1'b1;
        end else begin
          offer_sent_q <= 1'b1;
        end
      end
      if (snoop_done_i && !offer_phase) begin
        snoop_done_q  <= 1'b1;
        snoop_dirty_q <= snoop_done_data_i.dirty;
      end

      // The stash target took the line: it becomes the only holder and
      // owner once the CompAck is in
      if (snoop_done_i && offer_phase) begin
        offer_done_q <= 1'b1;
        accepted_q   <= snoop_done_data_i.kept[target_q];
        if (snoop_done_data_i.kept[target_q]) begin
          complete_needed_q <= 1'b1;
          update_q <= '{
              state: LlcDirty,
              core_valid: core_vec_t'(1) << target_q,
              owner_valid: 1'b1,
              owner: target_q
          };
        end
      end

      // The final entry of a hit depends on the snoop answers: a core that
      // did not keep its copy loses its bit, and dirty data makes it Dirty.
      // A stash or atomic already wrote an entry with no holders.
      if (snoop_done_i && !offer_phase && hit_snoop_q && !stash_q && !atomic_q) begin
        complete_needed_q <= !clean_q && (snoop_done_data_i.dirty
            || |(snoop_mask_q & ~snoop_done_data_i.kept & update_q.core_valid));
        update_q.core_valid <= update_q.core_valid & ~(snoop_mask_q & ~snoop_done_data_i.kept);
        if (snoop_done_data_i.dirty) begin
          update_q.state <= LlcDirty;
        end
      end
      if (mem_issued_i) begin
        mem_sent_q <= 1'b1;
      end
      if (mem_done_i) begin
        mem_done_q  <= 1'b1;
        mem_error_q <= mem_error_i;
      end

      // A fill that memory failed is taken out of the directory
      if (mem_done_i && mem_error_i && fill_q) begin
        complete_needed_q <= 1'b1;
        invalidated_q <= 1'b1;
        update_q <= '{state: LlcInvalid, core_valid: '0, owner_valid: 1'b0, owner: '0};
      end
      if (read_issued_i) begin
        read_sent_q <= 1'b1;
        if (!victim_read_needed) begin
          response_queued_q <= 1'b1;
        end
      end
      if (read_accepted_i) begin
        read_accepted_q <= 1'b1;
      end
      // An atomic on an uncorrectable array copy changes no data, so the
      // line keeps its old Clean or Dirty state, now with no holder
      if (write_issued_i && line_write && atomic_q && !miss_q && linebuf_error_q) begin
        complete_needed_q <= 1'b1;
        update_q.state <= previous_state_q;
      end
      if (write_issued_i) begin
        if (line_write) begin
          write_sent_q <= 1'b1;
        end else begin
          offer_write_sent_q <= 1'b1;
        end
        if (write_respond) begin
          response_queued_q <= 1'b1;
        end
      end
      if (write_done_i) begin
        if (offer_write_sent_q) begin
          offer_write_done_q <= 1'b1;
        end else begin
          write_done_q <= 1'b1;
        end
      end
      if (rsp_issued_i) begin
        if (dbid_request) begin
          dbid_sent_q <= 1'b1;
        end else begin
          rsp_sent_q <= 1'b1;
        end
      end
      if (rsp_request_o) begin
        response_queued_q <= 1'b1;
      end
      if (commit_issued_i) begin
        commit_sent_q <= 1'b1;
      end
      if (pass_issued_i && pass_complete_o) begin
        complete_sent_q <= 1'b1;
      end
      if (complete_result) begin
        if (result_data_i.outcome == OutcomeDone) begin
          complete_done_q <= 1'b1;
        end else begin
          complete_sent_q <= 1'b0;
        end
      end
      if (ack_i) begin
        ack_done_q <= 1'b1;
      end
      if (expired) begin
        timed_out_q <= 1'b1;
      end

      // Write data that never came: the line keeps its data and state, and
      // only the writer's bit and ownership go. A stash's fill holds no data
      // at all and is taken out again. An atomic writes its line unchanged.
      if (expired && want_wdat_q && !atomic_q) begin
        complete_needed_q <= 1'b1;
        update_q.state <= previous_state_q;
        if (fill_q) begin
          invalidated_q <= 1'b1;
          update_q <= '{state: LlcInvalid, core_valid: '0, owner_valid: 1'b0, owner: '0};
        end
      end
      if (record_issued_i) begin
        recorded_q <= 1'b1;
      end
      if (retire_issued_i) begin
        retire_sent_q <= 1'b1;
      end
      timer_q <= waiting ? timer_q + 16'd1 : '0;

      // Memory write of a clean operation, then its final entry: Clean when
      // memory took the data, still Dirty when the write failed, gone for
      // CleanInvalid whatever happened
      if (wb_request_issued_i) begin
        wb_requested_q <= 1'b1;
      end
      if (wb_granted_i) begin
        wb_taken_q <= 1'b1;
        victim_wb_id_q <= wb_granted_id_i;
      end
      if (wb_done_i) begin
        wb_done_q  <= 1'b1;
        wb_error_q <= wb_error_i;
      end
      if (in_flow && clean_q && !settled_q && snoops_settled
          && (!snoop_dirty_q || write_done_q) && (!clean_write || wb_done_q || wb_done_i)) begin
        settled_q <= 1'b1;
        complete_needed_q <= 1'b1;
        update_q.owner_valid <= 1'b0;
        if (clean_write) begin
          update_q.state <= (wb_done_i ? wb_error_i : wb_error_q) ? LlcDirty : LlcClean;
        end else begin
          update_q.state <= previous_state_q;
        end
        if (opcode_q == OpCleanInvalid) begin
          invalidated_q <= 1'b1;
          update_q.state <= LlcInvalid;
          update_q.core_valid <= '0;
        end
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
      if (expired && |wdat_open_o) begin
        wdat_owed_q <= wdat_open_o & ~(linebuf_write_i ? 2'(1) << linebuf_beat_i : 2'b00);
      end else if (wdat_late_i) begin
        wdat_owed_q[wdat_late_beat_i] <= 1'b0;
      end else if (linebuf_write_i && !atomic_q) begin
        // A beat taken just before the timeout lands just after it
        wdat_owed_q[linebuf_beat_i] <= 1'b0;
      end
      if (expired && ack_open_o) begin
        ack_owed_q <= 1'b1;
      end else if (ack_late_i) begin
        ack_owed_q <= 1'b0;
      end
    end
  end

  // Fields the flows of this tracker do not read
  logic unused_inputs;
  assign unused_inputs = ^{alloc_data_i, result_data_i, snoop_done_data_i, maint_req_q, maint_entry};

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------

  `SMN_ASSERT(AllocWhenFree, alloc_i |-> state_q == StIdle)
  `SMN_ASSERT(LookupResultExpected, lookup_result |-> state_q == StLookup)
  `SMN_ASSERT(CompleteResultExpected,
              complete_result |-> in_flow && complete_sent_q && !complete_done_q)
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
  `SMN_ASSERT(WbGrantedOnce, wb_granted_i |-> wb_requested_q && !wb_taken_q)
  `SMN_ASSERT(WbDoneExpected, wb_done_i |-> wb_taken_q && commit_sent_q && !wb_done_q)
  `SMN_ASSERT(
      SnoopDoneExpected,
      snoop_done_i |-> in_flow && (offer_phase ? !offer_done_q : snoop_sent_q && !snoop_done_q))
  `SMN_ASSERT(MemDoneExpected, mem_done_i |-> in_flow && mem_sent_q && !mem_done_q)
  `SMN_ASSERT(
      WriteDoneExpected,
      write_done_i |-> in_flow && (offer_write_sent_q ? !offer_write_done_q : (write_sent_q || scrub_read_q) && !write_done_q))
  `SMN_ASSERT(ReadAcceptedOnce, read_accepted_i |-> read_sent_q && !read_accepted_q)
  `SMN_ASSERT(AckWhenOpen, ack_i |-> ack_open_o)
  `SMN_ASSERT(OperandWhenOpen, operand_write_i |-> wdat_open_o[0] && atomic_q)
  `SMN_ASSERT(LinebufWriteInLife, linebuf_write_i |-> !(state_q inside {StIdle, StDrain, StOwed}))
  `SMN_ASSERT(FillHasData, write_issued_i && miss_q && line_write |-> fill_ready && victim_settled)
  `SMN_ASSERT(DecisionKnown, take_decision |-> !$isunknown(result_data_i.action))
  `SMN_ASSERT(MarkedPassRefused, take_decision && illegal_q |-> refused)
  `SMN_ASSERT(MarkedPassOnly, pass_request_o && illegal_q |-> !pass_complete_o)
  `SMN_ASSERT(OneRecord, !(timed_out_q && protocol_q))
  `SMN_ASSERT(LateOnlyWhenOwed, wdat_late_i |-> wdat_owed_q[wdat_late_beat_i])
  `SMN_ASSERT(LateAckOnlyWhenOwed, ack_late_i |-> ack_owed_q)
  `SMN_COVER(StashAccepted, offer_write_needed && offer_write_done_q)
  `SMN_COVER(CleanWriteFailed, wb_done_i && wb_error_i)
  `SMN_COVER(DrainAfterRelease, state_q == StDrain && !retire_request_o)
  `SMN_COVER(OwedAfterRetire, state_q == StOwed)

`ifndef SYNTHESIS
  // Retirement bound. A tracker holds its line for at most hold_bound cycles:
  // two passes, a memory read and write, four agent waits capped by the
  // timeout, an array write, and the shared ports' round robin. It retires
  // within retire_bound of its allocation, behind at most every other tracker
  // and every writeback entry. A final Comp that waits on the agent's ready
  // after the release is the agent's own time and is not counted.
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
      + 4 * (longint'(timeout_i) + 2) + longint'(ARRAY_WAIT) + PortWait + 8;
  assign retire_bound = Trackers * hold_bound + Entries * EntryHold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_cycles <= 0;
      life_cycles <= 0;
    end else begin
      hold_cycles <= (state_q inside {StFlow, StRelease}) ? hold_cycles + 1 : 0;
      life_cycles <= (state_q inside {StLookup, StParked, StRetry, StFlow, StRelease})
          ? life_cycles + 1 : 0;
    end
  end

  `SMN_ASSERT(HoldBound, hold_cycles <= hold_bound)
  `SMN_ASSERT(RetireBound, life_cycles <= retire_bound)
`endif

endmodule
