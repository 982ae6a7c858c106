// Next steps of one tracker's flow
//
// From the request, the lookup's decision and the progress flags we derive
// which snoop, memory read, array access, message and record the tracker may
// ask for in this cycle, and whether the flow is done. Nothing here holds
// state: every step is asked for until the progress flags show it was taken.

`include "smn_assert.svh"

module smn_tracker_sequence
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned SLICE_INDEX = 0,
    parameter int unsigned INDEX = 0
) (
    // Clock and reset of the checks only
    input logic clk_i,
    input logic rst_ni,

    input tracker_request_t        request_i,
    input tracker_decision_t       decision_i,
    input tracker_flags_t          flags_i,
    input llc_state_e              previous_state_i,
    input wb_id_t                  victim_wb_id_i,
    input logic              [1:0] beats_i,
    input logic                    operand_i,
    input logic                    linebuf_error_i,

    // The agent took the message that asks for its answer
    input logic message_taken_i,

    // Lifecycle: running the flow, or still allowed to send its RSP
    input logic in_flow_i,
    input logic rsp_window_i,

    // Stash offer outcome
    input logic stash_finished_i,
    input logic stash_timed_out_i,

    // A scrub step reads its way through the data controller
    input logic scrub_read_i,

    // Facts the progress flags are updated from
    output logic snoops_settled_o,
    output logic clean_write_o,
    output logic victim_read_needed_o,
    output logic write_respond_o,
    output logic dbid_request_o,
    output logic comp_needed_o,
    output logic waiting_o,
    output logic done_o,

    output logic                 pass_complete_o,
    output logic                 snoop_request_o,
    output snoop_request_t       snoop_o,
    output logic                 mem_request_o,
    output mem_read_t            mem_o,
    output logic                 read_request_o,
    output data_read_t           read_o,
    output logic                 write_request_o,
    output data_write_t          write_o,
    output logic           [1:0] wdat_open_o,
    output logic                 ack_open_o,
    output logic                 rsp_request_o,
    output slice_rsp_t           rsp_o,
    output logic                 commit_request_o,
    output wb_id_t               commit_id_o,
    output logic                 commit_drop_o,
    output logic                 wb_request_o,
    output wb_request_t          wb_o,
    output logic                 record_request_o,
    output error_event_t         record_o,
    output logic                 offer_valid_o,
    output stash_offer_t         offer_o,

    // Passes and the release of the line locks
    input  way_update_t   update_i,
    output pass_t         pass_o,
    output lock_release_t release_o
);

  localparam tracker_id_t Self = tracker_id_t'(INDEX);
  localparam handle_t OwnHandle = '{snoop: 1'b0, tracker: Self};

  tracker_request_t  req;
  tracker_decision_t dec;
  tracker_flags_t    flags;

  assign req   = request_i;
  assign dec   = decision_i;
  assign flags = flags_i;

  // ---------------------------------------------------------------------
  // What the facts allow
  // ---------------------------------------------------------------------

  logic victim_snoop;
  logic need_snoop;
  logic snoops_settled;
  logic victim_llc_dirty;
  logic victim_read_needed;
  logic victim_settled;
  logic fill_ready;
  logic line_complete;
  logic hit_data;
  logic hit_read_needed;
  logic atomic_read_needed;
  logic clean_write;
  logic clean_read_needed;
  logic read_needed;
  logic write_needed;
  logic write_ready;
  logic write_to_array;
  logic write_respond;
  logic comp_needed;
  logic comp_ready;
  logic rsp_queued;
  logic commit_needed;
  logic commit_ready;
  logic wdat_complete;
  logic record_needed;

  assign victim_snoop = dec.fill && dec.victim_valid && |dec.victim_holders;
  assign need_snoop = dec.hit_snoop || victim_snoop;
  assign snoops_settled = !need_snoop || flags.snoop_done;
  assign victim_llc_dirty = dec.fill && dec.victim_valid && dec.victim_dirty;

  // Dirty snoop data of the victim wins over the array copy
  assign victim_read_needed = victim_llc_dirty
      && (!victim_snoop || (flags.snoop_done && !flags.snoop_dirty));
  assign victim_settled = !victim_llc_dirty || flags.read_accepted
      || (flags.snoop_done && flags.snoop_dirty);

  assign line_complete = (beats_i == 2'b11);
  assign fill_ready = flags.mem_done && (flags.mem_error || line_complete);

  // A read hit whose owner was snooped gets the array copy when no newer
  // data came; an atomic hit reads the array into its line buffer the same way
  assign hit_data = dec.hit_snoop && !dec.send_comp && !dec.want_wdat && !dec.clean;
  assign hit_read_needed = hit_data && flags.snoop_done && !flags.snoop_dirty;
  assign atomic_read_needed = dec.atomic && dec.hit && snoops_settled && !flags.snoop_dirty;

  // A clean operation writes memory when the line was Dirty or the owner
  // sent data. The array gets the owner's data first, and the writeback
  // entry is then filled from the array.
  assign clean_write = dec.clean && snoops_settled
      && (previous_state_i == LlcDirty || flags.snoop_dirty);
  assign clean_read_needed = clean_write && flags.wb_taken
      && (!flags.snoop_dirty || flags.write_done);

  assign read_needed = victim_read_needed || hit_read_needed || atomic_read_needed
      || clean_read_needed || scrub_read_i;

  // The fill waits for the victim's array copy to be read first
  always_comb begin
    write_needed = 1'b0;
    write_ready  = 1'b0;
    if (dec.atomic) begin
      write_needed = 1'b1;
      write_ready  = (operand_i || flags.timed_out)
          && (dec.miss ? (fill_ready && victim_settled) : (snoops_settled && line_complete));
    end else if (dec.miss) begin
      write_needed = 1'b1;
      write_ready  = fill_ready && victim_settled;
    end else if (dec.stash) begin
      write_needed = line_complete && !flags.timed_out;
      write_ready  = snoops_settled && victim_settled;
    end else if (dec.hit_snoop) begin
      write_needed = flags.snoop_done && flags.snoop_dirty;
      write_ready  = 1'b1;
    end else if (dec.want_wdat) begin
      write_needed = line_complete && !flags.timed_out;
      write_ready  = 1'b1;
    end
  end

  // An atomic with nothing worth keeping writes nothing: its line failed, or
  // the operand timed out on a line no newer than the array
  always_comb begin
    write_to_array = !(dec.miss && flags.mem_error);
    if (dec.atomic) begin
      write_to_array = !(linebuf_error_i || (dec.miss && flags.mem_error))
          && !(flags.timed_out && !dec.miss && !flags.snoop_dirty);
    end
  end
  assign write_respond = dec.miss || hit_data || dec.atomic;

  // RSP: DBIDResp first when write data is wanted, then a Comp. A WriteStash
  // gets its Comp once the line is in the array, a clean operation after its
  // memory write.
  assign comp_needed   = dec.send_comp || dec.stash;

  always_comb begin
    comp_ready = !dec.hit_snoop || flags.snoop_done;
    if (dec.stash) begin
      comp_ready = flags.dbid_sent && (flags.write_done || flags.timed_out);
    end else if (dec.clean) begin
      comp_ready = flags.settled;
    end
  end

  assign rsp_queued = (!dec.want_wdat || flags.dbid_sent)
      && (!comp_needed || flags.rsp_sent || rsp_request_o);

  assign commit_needed = dec.victim_wb || flags.wb_taken;
  assign commit_ready = (!victim_snoop || flags.snoop_done)
      && (!(victim_read_needed || flags.wb_taken) || flags.read_accepted);

  assign wdat_complete = !dec.want_wdat || flags.timed_out
      || (dec.atomic ? operand_i : line_complete);

  assign record_needed = flags.timed_out || flags.protocol || stash_timed_out_i;

  assign done_o = in_flow_i
      && snoops_settled
      && (!dec.miss || flags.mem_done)
      && (!read_needed || flags.read_accepted)
      && (!write_needed || (flags.write_sent && flags.write_done))
      && wdat_complete
      && rsp_queued
      && (!commit_needed || flags.commit_sent)
      && (!dec.clean || flags.settled)
      && (!dec.stash || flags.timed_out || stash_finished_i)
      && (!flags.complete_needed || flags.complete_done)
      && (!dec.expect_ack || flags.ack_done || flags.timed_out)
      && (!record_needed || flags.recorded)
      && (!scrub_read_i || flags.write_done);

  assign snoops_settled_o = snoops_settled;
  assign clean_write_o = clean_write;
  assign victim_read_needed_o = victim_read_needed;
  assign write_respond_o = write_respond;
  assign comp_needed_o = comp_needed;

  // ---------------------------------------------------------------------
  // Requests to the shared ports
  // ---------------------------------------------------------------------

  assign pass_complete_o = in_flow_i && flags.complete_needed && !flags.complete_sent;

  always_comb begin
    pass_o = '0;
    pass_o.kind = pass_complete_o ? PassComplete : (req.maint ? PassMaint : PassLookup);
    pass_o.tracker = Self;
    pass_o.opcode = req.opcode;
    pass_o.line_addr = req.maint ? req.maint_req.line_addr : req.line_addr;
    pass_o.set = req.set;
    pass_o.agent = req.agent;
    pass_o.cls = req.cls;
    pass_o.txn_id = req.txn_id;
    pass_o.illegal = req.illegal;
    pass_o.maint_kind = req.maint_req.kind;
    // Only the lookup of a maintenance step names its way up front. Its
    // completion pass writes the way the lookup found, as for a request.
    pass_o.way = req.way;
    if (req.maint && !pass_complete_o) begin
      pass_o.way = req.maint_req.way;
    end
    pass_o.update = update_i;
  end

  assign release_o = '{tracker: Self, keep_way: dec.keep_way && !flags.invalidated};

  // The hit's or the victim's snoops. A stash offer uses the same slot later,
  // through the stash unit.
  assign snoop_request_o = in_flow_i && need_snoop && !flags.snoop_sent;

  always_comb begin
    snoop_o = '0;
    snoop_o.tracker = Self;
    snoop_o.opcode = req.opcode;
    if (victim_snoop) begin
      snoop_o.kind = SnpInvalidate;
      snoop_o.line_addr = dec.victim_line;
      snoop_o.cores = dec.victim_holders;
      snoop_o.sink = dec.victim_wb ? SinkWriteback : SinkDrop;
      snoop_o.wb_id = victim_wb_id_i;
    end else begin
      snoop_o.kind = dec.snoop_kind;
      snoop_o.line_addr = req.line_addr;
      snoop_o.cores = dec.snoop_mask;
      snoop_o.sink = dec.stash ? SinkDrop : SinkLineBuffer;
    end
  end

  assign mem_request_o = in_flow_i && dec.miss && !flags.mem_sent;
  assign mem_o = '{tracker: Self, line_addr: req.line_addr};

  // Header of the data that goes to the requester
  rdat_header_t header;

  always_comb begin
    header = '0;
    header.agent = req.agent;
    header.txn_id = req.txn_id;
    header.handle = OwnHandle;
    header.state = (dec.miss && flags.mem_error) ? PrivI : dec.grant;
  end

  assign read_request_o = in_flow_i && read_needed && !flags.read_sent;

  always_comb begin
    read_o = '0;
    read_o.set = req.set;
    read_o.way = req.way;
    read_o.dest = DestResponse;
    if (victim_read_needed || clean_read_needed) begin
      read_o.dest = DestWriteback;
    end else if (dec.atomic) begin
      read_o.dest = DestLineBuffer;
    end else if (scrub_read_i) begin
      read_o.dest = DestScrub;
    end
    read_o.tracker = Self;
    read_o.wb_id   = victim_wb_id_i;
    read_o.header  = header;
  end

  assign write_request_o = in_flow_i && write_needed && write_ready && !flags.write_sent;

  always_comb begin
    write_o = '0;
    write_o.set = req.set;
    write_o.way = req.way;
    write_o.tracker = Self;
    write_o.header = header;
    write_o.write = write_to_array;
    write_o.respond = write_respond;
    write_o.error = linebuf_error_i || (dec.miss && flags.mem_error);
    if (dec.atomic) begin
      write_o.atomic = '{
          valid: 1'b1,
          protocol_error: flags.timed_out,
          op: req.atomic_op,
          size: req.atomic_size,
          offset: req.offset
      };
    end
  end

  // Each beat is taken once; a repeated beat is unexpected. An atomic's
  // operand is its only beat and does not go to the line buffer.
  assign wdat_open_o = {2{in_flow_i && dec.want_wdat && flags.response_queued && !flags.timed_out}}
      & (dec.atomic ? {1'b0, !operand_i} : ~beats_i);
  // A CompAck is taken once the grant is queued for the agent: the Comp of a
  // CleanUnique without data, otherwise beat 0 in the response queue
  assign ack_open_o = in_flow_i && dec.expect_ack && !flags.ack_done && !flags.timed_out
      && (dec.send_comp ? flags.response_queued : flags.data_queued);

  // Timer of the agent waits, CompAck or WDAT, which never overlap. It runs
  // only once the agent has taken the DBIDResp, or the last beat or Comp of
  // its grant, so an agent that holds its ready low is never timed out.
  assign waiting_o = (ack_open_o || |wdat_open_o) && message_taken_i;

  assign dbid_request_o = dec.want_wdat && !flags.dbid_sent;
  assign rsp_request_o = rsp_window_i && (dbid_request_o
      || (comp_needed && comp_ready && !flags.rsp_sent && !dbid_request_o));

  always_comb begin
    rsp_o = '0;
    rsp_o.agent = req.agent;
    rsp_o.rsp.kind = dbid_request_o ? RspDbidResp : RspComp;
    rsp_o.rsp.txn_id = req.txn_id;
    rsp_o.rsp.slice = slice_id_t'(SLICE_INDEX);
    rsp_o.rsp.handle = OwnHandle;
    rsp_o.rsp.state = dbid_request_o ? PrivI : dec.grant;
    rsp_o.rsp.err = dec.err;
    if (!dbid_request_o && flags.wb_error) begin
      rsp_o.rsp.err = ErrWrite;
    end else if (!dbid_request_o && dec.stash && flags.timed_out) begin
      rsp_o.rsp.err = ErrProtocol;
    end
  end

  assign commit_request_o = in_flow_i && commit_needed && commit_ready && !flags.commit_sent;
  assign commit_id_o = victim_wb_id_i;
  assign commit_drop_o = !((victim_snoop && flags.snoop_dirty) || victim_read_needed
      || clean_read_needed);

  assign wb_request_o = in_flow_i && clean_write && !flags.wb_requested;
  assign wb_o = '{tracker: Self, line_addr: req.line_addr};

  assign record_request_o = in_flow_i && record_needed && !flags.recorded;

  always_comb begin
    record_o = '0;
    record_o.valid = 1'b1;
    record_o.kind = flags.protocol ? EvProtocol : EvTimeout;
    record_o.line_addr = req.line_addr;
    record_o.agent = stash_timed_out_i ? agent_id_t'(req.target) : req.agent;
    record_o.opcode = req.opcode;
  end

  // The offer starts in the cycle the Comp is queued and does not wait for
  // the I/O agent to take it, so an agent holding RSP ready low never keeps
  // the line. Only a line the I/O agent wrote is offered.
  assign offer_valid_o = in_flow_i && dec.stash && !flags.timed_out && flags.write_done
      && snoops_settled && comp_ready;
  assign offer_o = '{target: req.target, line_addr: req.line_addr, set: req.set, way: req.way};

  // Fields this module does not read
  logic unused_fields;
  assign unused_fields = ^{flags.retire_sent, flags.wb_done, flags.message_taken};

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------

  // Checked only out of reset, because the flags mean nothing before it
`ifndef SYNTHESIS
  logic asks_any;
  assign asks_any = snoop_request_o || mem_request_o || read_request_o || write_request_o
      || commit_request_o || wb_request_o || record_request_o || pass_complete_o;
`endif

  `SMN_ASSERT(OfferAfterSnoops, !(snoop_request_o && offer_valid_o))
  `SMN_ASSERT(DoneAsksNothing, !done_o || !asks_any)
  `SMN_ASSERT(FillAfterVictimRead,
              !(write_request_o && dec.miss && victim_read_needed && !flags.read_accepted))

endmodule
