// CompAck and write data matching for the trackers of one slice
//
// An agent's CompAck or WDAT beat names its tracker by handle. We take it
// when that tracker has the wait open for that agent, mark a late one that a
// timed-out tracker still owes, and log everything else as a protocol error,
// together with the trackers' own records (timeouts and illegal requests).

`include "smn_assert.svh"

module smn_tracker_answers
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned TRACKERS = 48
) (
    input logic clk_i,
    input logic rst_ni,

    // What each tracker waits for
    input agent_id_t [TRACKERS-1:0]      agent_i,
    input logic      [TRACKERS-1:0]      ack_open_i,
    input agent_id_t [TRACKERS-1:0]      ack_agent_i,
    input logic      [TRACKERS-1:0]      ack_owed_i,
    input logic      [TRACKERS-1:0][1:0] wdat_open_i,
    input logic      [TRACKERS-1:0][1:0] wdat_owed_i,
    input logic      [TRACKERS-1:0]      wdat_operand_i,

    // CompAck and WDAT from the agents
    input  logic                       srsp_valid_i,
    input  slice_srsp_t                srsp_i,
    input  logic                       stash_ack_expected_i,
    output logic        [TRACKERS-1:0] ack_o,
    output logic        [TRACKERS-1:0] ack_late_o,
    input  logic                       wdat_valid_i,
    input  slice_wdat_t                wdat_i,
    output logic                       wdat_request_o,
    output logic                       wdat_take_o,
    output logic                       wdat_operand_o,
    output logic        [TRACKERS-1:0] operand_o,
    output logic        [TRACKERS-1:0] wdat_late_o,

    // Beat on its way into the line buffer
    input logic        linebuf_pending_i,
    input tracker_id_t linebuf_pending_tracker_i,
    input logic        linebuf_pending_beat_i,

    // Tracker records
    input  logic         [TRACKERS-1:0] record_request_i,
    input  error_event_t [TRACKERS-1:0] record_i,
    output logic         [TRACKERS-1:0] record_issued_o,
    output logic         [TRACKERS-1:0] record_queued_o,

    output error_event_t error_event_o
);

  localparam int unsigned TrackerBits = (TRACKERS > 1) ? unsigned'($clog2(TRACKERS)) : 1;
  localparam int unsigned Slots = 1 << TrackerBits;

  // Padded views, so that a read by a tracker index never passes the last
  // entry
  logic      [Slots-1:0]      ack_open_at;
  logic      [Slots-1:0]      ack_owed_at;
  agent_id_t [Slots-1:0]      ack_agent_at;
  logic      [Slots-1:0][1:0] wdat_open_at;
  logic      [Slots-1:0][1:0] wdat_owed_at;
  logic      [Slots-1:0]      wdat_operand_at;
  agent_id_t [Slots-1:0]      agent_at;

  for (genvar t = 0; t < Slots; t++) begin : g_view
    if (t < TRACKERS) begin : g_live
      assign ack_open_at[t] = ack_open_i[t];
      assign ack_owed_at[t] = ack_owed_i[t];
      assign ack_agent_at[t] = ack_agent_i[t];
      assign wdat_open_at[t] = wdat_open_i[t];
      assign wdat_owed_at[t] = wdat_owed_i[t];
      assign wdat_operand_at[t] = wdat_operand_i[t];
      assign agent_at[t] = agent_i[t];
    end else begin : g_pad
      assign ack_open_at[t] = 1'b0;
      assign ack_owed_at[t] = 1'b0;
      assign ack_agent_at[t] = '0;
      assign wdat_open_at[t] = '0;
      assign wdat_owed_at[t] = '0;
      assign wdat_operand_at[t] = 1'b0;
      assign agent_at[t] = '0;
    end
  end

  // ---------------------------------------------------------------------
  // CompAck
  // ---------------------------------------------------------------------

  tracker_id_t ack_tracker;
  logic        ack_in_range;
  logic        ack_expected;
  logic        srsp_mine;
  logic        unexpected_srsp;

  // A CompAck with a state or data_follows set is taken, and logged as well
  logic        ack_from_agent;
  logic        ack_malformed;
  logic        ack_is_late;

  assign srsp_mine = srsp_valid_i && (srsp_i.srsp.kind == SrspCompAck);
  assign ack_tracker = srsp_i.srsp.handle.tracker;
  assign ack_in_range = (32'(ack_tracker) < TRACKERS);
  assign ack_from_agent = ack_in_range && !srsp_i.srsp.handle.snoop
      && (ack_agent_at[TrackerBits'(ack_tracker)] == agent_id_t'(srsp_i.core));
  assign ack_expected = ack_from_agent && ack_open_at[TrackerBits'(ack_tracker)];
  assign ack_is_late = ack_from_agent && ack_owed_at[TrackerBits'(ack_tracker)];
  assign ack_malformed = (srsp_i.srsp.state != PrivI) || srsp_i.srsp.data_follows;
  assign unexpected_srsp = srsp_mine && (!(ack_expected || stash_ack_expected_i) || ack_malformed);

  for (genvar t = 0; t < TRACKERS; t++) begin : g_ack
    assign ack_o[t] = srsp_mine && ack_expected && (ack_tracker == tracker_id_t'(unsigned'(t)));
    assign ack_late_o[t] = srsp_mine && !ack_expected && ack_is_late
        && (ack_tracker == tracker_id_t'(unsigned'(t)));
  end

  // ---------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------

  tracker_id_t wdat_tracker;
  logic        wdat_mine;
  logic        wdat_from_agent;
  logic        wdat_expected;
  logic        wdat_is_late;
  logic        unexpected_wdat;

  assign wdat_mine = wdat_valid_i && !wdat_i.wdat.handle.snoop;
  assign wdat_tracker = wdat_i.wdat.handle.tracker;
  assign wdat_from_agent = (32'(wdat_tracker) < TRACKERS)
      && (agent_at[TrackerBits'(wdat_tracker)] == wdat_i.agent);

  // A beat still on its way into the line buffer is not open again. An
  // operand never goes there.
  logic wdat_in_flight;

  assign wdat_in_flight = linebuf_pending_i && (linebuf_pending_tracker_i == wdat_tracker)
      && (linebuf_pending_beat_i == wdat_i.wdat.beat) && !wdat_operand_at[TrackerBits'(wdat_tracker)];
  assign wdat_expected = wdat_from_agent && !wdat_in_flight
      && wdat_open_at[TrackerBits'(wdat_tracker)][wdat_i.wdat.beat];
  assign wdat_is_late = wdat_from_agent
      && wdat_owed_at[TrackerBits'(wdat_tracker)][wdat_i.wdat.beat];
  assign unexpected_wdat = wdat_mine && !wdat_expected;

  for (genvar t = 0; t < TRACKERS; t++) begin : g_late
    assign wdat_late_o[t] = unexpected_wdat && wdat_is_late
        && (wdat_tracker == tracker_id_t'(unsigned'(t)));
  end

  // An atomic's operand goes to the atomics unit, every other beat to the
  // line buffer
  assign wdat_request_o = wdat_mine;
  assign wdat_take_o = wdat_mine && wdat_expected;
  assign wdat_operand_o = wdat_take_o && wdat_operand_at[TrackerBits'(wdat_tracker)];

  for (genvar t = 0; t < TRACKERS; t++) begin : g_operand
    assign operand_o[t] = wdat_operand_o && (wdat_tracker == tracker_id_t'(unsigned'(t)));
  end

  // ---------------------------------------------------------------------
  // Error records
  // ---------------------------------------------------------------------

  // Unexpected answers are logged in the cycle they arrive. Tracker records
  // (timeouts and illegal requests) wait for a free cycle.
  error_event_t                srsp_record;
  error_event_t                wdat_record;
  logic                        record_any;
  error_event_t                record_picked;
  logic                        record_take;
  logic         [TRACKERS-1:0] unused_record_pending;

  always_comb begin
    srsp_record = '0;
    srsp_record.valid = unexpected_srsp;
    srsp_record.kind = EvProtocol;
    srsp_record.agent = agent_id_t'(srsp_i.core);
    wdat_record = '0;
    wdat_record.valid = unexpected_wdat;
    wdat_record.kind = EvProtocol;
    wdat_record.agent = wdat_i.agent;
  end

  smn_tracker_port #(
      .T(error_event_t),
      .N(TRACKERS)
  ) u_record_port (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(record_request_i),
      .urgent_i ('0),
      .block_i  ('0),
      .data_i   (record_i),
      .issued_o (record_issued_o),
      .pending_o(unused_record_pending),
      .queued_o (record_queued_o),
      .valid_o  (record_any),
      .data_o   (record_picked),
      .ready_i  (record_take)
  );

  smn_error_record u_error_record (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .first_i      (srsp_record),
      .second_i     (wdat_record),
      .other_valid_i(record_any),
      .other_i      (record_picked),
      .other_ready_o(record_take),
      .event_o      (error_event_o)
  );

  `SMN_ASSERT(AckOneTaker, !(ack_expected && stash_ack_expected_i))
  `SMN_ASSERT(OperandOnePerCycle, $onehot0(operand_o))
  `SMN_ASSERT_KNOWN(SrspValidKnown, srsp_valid_i)
  `SMN_ASSERT_KNOWN(WdatValidKnown, wdat_valid_i)

endmodule
