// Stash unit of one slice
//
// A WriteStash tracker hands us its line in the cycle it queues the I/O
// agent's Comp. We send SnpStash to the target through the tracker's own
// snoop slot, and on an accept we send the line to the target in E from the
// tracker's line buffer and wait for its CompAck, timed by the tracker's own
// wait timer from the cycle the target takes the last beat. An accept that
// comes after its offer timed out gets two blank RDAT beats with state I and
// ErrProtocol, so the core can end its hold.

`include "smn_assert.svh"

module smn_stash
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned TRACKERS = 48
) (
    input logic clk_i,
    input logic rst_ni,

    // Offers from the trackers, and how each one went
    input  logic         [TRACKERS-1:0] offer_valid_i,
    input  stash_offer_t [TRACKERS-1:0] offer_i,
    output logic         [TRACKERS-1:0] accept_o,
    output logic         [TRACKERS-1:0] finished_o,
    output logic         [TRACKERS-1:0] timed_out_o,
    output logic         [TRACKERS-1:0] owed_o,

    // SnpStash through the tracker's snoop slot
    output logic           [TRACKERS-1:0] snoop_request_o,
    output snoop_request_t [TRACKERS-1:0] snoop_o,
    input  logic           [TRACKERS-1:0] snoop_issued_i,
    output logic           [TRACKERS-1:0] snoop_open_o,
    input  logic           [TRACKERS-1:0] snoop_done_i,
    input  snoop_done_t                   snoop_done_data_i,
    input  core_vec_t      [TRACKERS-1:0] snoop_owed_i,

    // Accepts that came after the slot timed out
    input logic [TRACKERS-1:0] late_accept_i,

    // Line buffer out to the target
    output logic        [TRACKERS-1:0] write_request_o,
    output data_write_t [TRACKERS-1:0] write_o,
    input  logic        [TRACKERS-1:0] write_issued_i,
    output logic        [TRACKERS-1:0] write_open_o,
    input  logic        [TRACKERS-1:0] write_done_i,
    input  logic        [TRACKERS-1:0] data_queued_i,

    // Last RDAT beats taken at the agent ports, and the slots whose data is
    // not taken yet
    input  rdat_taken_t [NumAgents-1:0] rdat_taken_i,
    output logic        [ TRACKERS-1:0] take_wait_o,

    // CompAck wait, timed by the tracker entry from the take of the data
    output logic [TRACKERS-1:0] ack_taken_o,
    output logic [TRACKERS-1:0] ack_waiting_o,
    input  logic [TRACKERS-1:0] ack_expired_i,

    // CompAck from the target
    input  logic        srsp_valid_i,
    input  slice_srsp_t srsp_i,
    output logic        ack_expected_o
);

  localparam int unsigned TrackerBits = (TRACKERS > 1) ? unsigned'($clog2(TRACKERS)) : 1;
  localparam int unsigned Slots = 1 << TrackerBits;

  typedef struct packed {
    logic sent;
    logic answered;
    logic accepted;
    logic data_sent;
    logic data_queued;
    logic data_done;
    logic data_taken;
    logic ack_done;
    logic timed_out;
  } offer_flags_t;

  offer_flags_t [   TRACKERS-1:0] flags_q;
  logic         [   TRACKERS-1:0] ack_owed_q;
  logic         [   TRACKERS-1:0] ack_open;
  logic         [   TRACKERS-1:0] skipped;

  // Late accepts waiting for their blank answer. The tracker stays owed
  // until the answer is both done in the array controller and queued, so a
  // later flow of the tracker never sees its queue report.
  logic         [   TRACKERS-1:0] late_q;
  logic         [   TRACKERS-1:0] late_sent_q;
  logic         [   TRACKERS-1:0] late_done_q;
  logic         [   TRACKERS-1:0] late_queued_q;

  // CompAck match, by handle and the slot's target
  logic                           ack_valid;
  logic         [TrackerBits-1:0] ack_slot;
  logic         [      Slots-1:0] ack_open_at;
  logic         [      Slots-1:0] ack_owed_at;
  core_id_t     [      Slots-1:0] target_at;
  logic                           ack_from_target;
  logic                           ack_late;

  for (genvar t = 0; t < Slots; t++) begin : g_view
    if (t < TRACKERS) begin : g_live
      assign ack_open_at[t] = ack_open[t];
      assign ack_owed_at[t] = ack_owed_q[t];
      assign target_at[t]   = offer_i[t].target;
    end else begin : g_pad
      assign ack_open_at[t] = 1'b0;
      assign ack_owed_at[t] = 1'b0;
      assign target_at[t]   = '0;
    end
  end

  assign ack_valid = srsp_valid_i && (srsp_i.srsp.kind == SrspCompAck) && !srsp_i.srsp.handle.snoop
      && (32'(srsp_i.srsp.handle.tracker) < TRACKERS);
  assign ack_slot = TrackerBits'(srsp_i.srsp.handle.tracker);
  assign ack_from_target = ack_valid && (target_at[ack_slot] == srsp_i.core);
  assign ack_expected_o = ack_from_target && ack_open_at[ack_slot];
  assign ack_late = ack_from_target && !ack_open_at[ack_slot] && ack_owed_at[ack_slot];

  for (genvar t = 0; t < TRACKERS; t++) begin : g_offer
    localparam tracker_id_t Self = tracker_id_t'(unsigned'(t));

    offer_flags_t flags;
    logic         ack_here;
    logic         late_here;
    logic         expired;
    logic         target_owed;
    logic         data_take;
    logic         late_open;
    logic         late_done;
    logic         late_queued;

    assign flags = flags_q[t];
    assign ack_here = ack_expected_o && (ack_slot == TrackerBits'(unsigned'(t)));
    assign late_here = ack_late && (ack_slot == TrackerBits'(unsigned'(t)));

    // A target that still owes this slot an answer from a timed-out snoop
    // gets no SnpStash, because its late answer would carry the same handle.
    // The offer counts as declined instead.
    assign target_owed = snoop_owed_i[t][offer_i[t].target];

    // Requests
    assign skipped[t] = offer_valid_i[t] && !flags.sent && !flags.answered && target_owed;
    assign snoop_request_o[t] = offer_valid_i[t] && !flags.sent && !flags.answered && !target_owed;
    assign snoop_open_o[t] = flags.sent && !flags.answered;
    assign accept_o[t] = snoop_done_i[t] && snoop_done_data_i.kept[offer_i[t].target];
    assign late_open = late_sent_q[t] && !late_done_q[t];
    assign late_done = late_done_q[t] || (late_open && write_done_i[t]);
    assign late_queued = late_queued_q[t] || (late_sent_q[t] && data_queued_i[t]);
    assign write_request_o[t] = (offer_valid_i[t] && flags.accepted && !flags.data_sent)
        || (late_q[t] && !late_sent_q[t]);
    assign write_open_o[t] = (flags.data_sent && !flags.data_done) || late_open;

    // A CompAck is taken once beat 0 is in the response queue, and its wait
    // starts when the target takes the last beat. Only the data of an
    // accepted offer is reported with stash set and a state other than I, and
    // it is awaited until taken, so no earlier offer's data can be taken for
    // it.
    assign data_take = rdat_taken_i[offer_i[t].target].valid
        && rdat_taken_i[offer_i[t].target].stash
        && (rdat_taken_i[offer_i[t].target].tracker == Self);
    assign ack_open[t] = offer_valid_i[t] && flags.accepted && flags.data_queued
        && !flags.ack_done && !flags.timed_out;
    assign ack_taken_o[t] = ack_open[t] && !flags.data_taken && data_take;
    assign ack_waiting_o[t] = ack_open[t] && flags.data_taken;
    assign take_wait_o[t] = ack_open[t] && !flags.data_taken;
    assign expired = ack_open[t] && ack_expired_i[t];

    assign finished_o[t] = flags.answered
        && (!flags.accepted || (flags.data_done && (flags.ack_done || flags.timed_out)));
    assign timed_out_o[t] = flags.timed_out;
    assign owed_o[t] = ack_owed_q[t] || late_q[t];

    always_comb begin
      snoop_o[t] = '0;
      snoop_o[t].tracker = Self;
      snoop_o[t].kind = SnpStash;
      snoop_o[t].line_addr = offer_i[t].line_addr;
      snoop_o[t].cores = core_vec_t'(1) << offer_i[t].target;
      snoop_o[t].sink = SinkDrop;
      snoop_o[t].opcode = OpWriteStash;
    end

    // The line goes out from the line buffer without an array write. A late
    // accept gets blank beats in I instead, which grant nothing.
    always_comb begin
      write_o[t] = '0;
      write_o[t].set = offer_i[t].set;
      write_o[t].way = offer_i[t].way;
      write_o[t].tracker = Self;
      write_o[t].respond = 1'b1;
      write_o[t].header.agent = agent_id_t'(offer_i[t].target);
      write_o[t].header.handle = '{snoop: 1'b0, tracker: Self};
      write_o[t].header.state = PrivE;
      write_o[t].header.stash = 1'b1;
      if (late_q[t]) begin
        write_o[t].header.state = PrivI;
        write_o[t].header.protocol_error = 1'b1;
        write_o[t].blank = 1'b1;
      end
    end

    // Progress, cleared once the tracker takes its offer back
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flags_q[t] <= '0;
      end else if (!offer_valid_i[t]) begin
        flags_q[t] <= '0;
      end else begin
        if (snoop_issued_i[t]) begin
          flags_q[t].sent <= 1'b1;
        end
        if (snoop_done_i[t]) begin
          flags_q[t].answered <= 1'b1;
          flags_q[t].accepted <= accept_o[t];
        end
        if (skipped[t]) begin
          flags_q[t].answered <= 1'b1;
        end
        if (write_issued_i[t]) begin
          flags_q[t].data_sent <= 1'b1;
        end
        if (data_queued_i[t] && flags.data_sent) begin
          flags_q[t].data_queued <= 1'b1;
        end
        if (data_take && flags.data_queued) begin
          flags_q[t].data_taken <= 1'b1;
        end
        if (write_done_i[t]) begin
          flags_q[t].data_done <= 1'b1;
        end
        if (ack_here) begin
          flags_q[t].ack_done <= 1'b1;
        end
        if (expired) begin
          flags_q[t].timed_out <= 1'b1;
        end
      end
    end

    // A CompAck still owed after the timeout keeps the tracker out of use,
    // so a late one is never taken for the answer of a later offer. One that
    // comes in the cycle the wait ends is taken and owes nothing.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ack_owed_q[t] <= 1'b0;
      end else if (expired && !ack_here) begin
        ack_owed_q[t] <= 1'b1;
      end else if (late_here) begin
        ack_owed_q[t] <= 1'b0;
      end
    end

    // Late accept answer
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        late_q[t] <= 1'b0;
        late_sent_q[t] <= 1'b0;
        late_done_q[t] <= 1'b0;
        late_queued_q[t] <= 1'b0;
      end else if (late_accept_i[t]) begin
        late_q[t] <= 1'b1;
        late_sent_q[t] <= 1'b0;
        late_done_q[t] <= 1'b0;
        late_queued_q[t] <= 1'b0;
      end else if (late_done && late_queued) begin
        late_q[t] <= 1'b0;
        late_sent_q[t] <= 1'b0;
        late_done_q[t] <= 1'b0;
        late_queued_q[t] <= 1'b0;
      end else begin
        if (late_q[t] && write_issued_i[t]) begin
          late_sent_q[t] <= 1'b1;
        end
        late_done_q[t]   <= late_done;
        late_queued_q[t] <= late_queued;
      end
    end

    `SMN_ASSERT(SnoopIssuedWhenAsked, snoop_issued_i[t] |-> snoop_request_o[t])
    `SMN_ASSERT(SnoopDoneExpected, snoop_done_i[t] |-> snoop_open_o[t] && offer_valid_i[t])
    `SMN_ASSERT(WriteIssuedWhenAsked, write_issued_i[t] |-> write_request_o[t])
    `SMN_ASSERT(WriteDoneExpected, write_done_i[t] |-> write_open_o[t])
    `SMN_ASSERT(OfferHeld,
                offer_valid_i[t] && !finished_o[t] |=> offer_valid_i[t] && $stable(offer_i[t]))
    `SMN_ASSERT(OwedTargetHeld, owed_o[t] |=> $stable(offer_i[t].target))
    `SMN_ASSERT(NewOfferNotOwed, $rose(offer_valid_i[t]) |-> !owed_o[t])
    `SMN_ASSERT(ExpiredOnlyWhenWaiting, ack_expired_i[t] |-> ack_open[t])
    `SMN_ASSERT(ExpiredOnlyTaken, ack_expired_i[t] |-> flags.data_taken)
    `SMN_ASSERT(DataTakenWhenQueued,
                data_take |-> offer_valid_i[t] && flags.data_queued && !flags.data_taken)
    `SMN_ASSERT(LateAcceptAlone, late_accept_i[t] |-> !late_q[t])
    `SMN_ASSERT(LateAnswerNotWithOffer, late_q[t] |-> !(offer_valid_i[t] && flags.accepted))
  end

  // Only the kept vector of an answer matters to an offer, and a stash
  // delivery always carries transaction ID 0
  logic unused_inputs;
  assign unused_inputs = ^{snoop_done_data_i, rdat_taken_i};

  // One slot at most per answer
  `SMN_ASSERT(AnswerOneSlot, $onehot0(snoop_done_i))
  `SMN_ASSERT(WriteDoneOneSlot, $onehot0(write_done_i))
  `SMN_ASSERT(LateAcceptOneSlot, $onehot0(late_accept_i))
  `SMN_ASSERT_VALID_KNOWN(AckKnown, srsp_valid_i, ack_expected_o)
  `SMN_COVER(StashAccepted, |(accept_o))
  `SMN_COVER(StashAckTimedOut, |(timed_out_o))
  `SMN_COVER(StashAckLate, ack_late)
  `SMN_COVER(StashTargetOwed, |(skipped))
  `SMN_COVER(StashLateAcceptAnswered, |(late_sent_q & write_done_i))

endmodule
