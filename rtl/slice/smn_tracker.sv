// Transaction trackers of one slice
//
// TRACKERS copies of smn_tracker_entry run the flows, and the stash unit
// runs the stash offers for them. This module steers the inputs to them by
// tracker index and chooses which beat is written into the line buffers. The
// shared ports, the answer matching, the line buffer RAM and the RSP queue
// are modules of their own.

`include "smn_assert.svh"

module smn_tracker
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned TRACKERS = 48,
    parameter int unsigned SLICE_INDEX = 0,
    // Terms of the retirement bound that other units set: the longest
    // memory read and write and the longest array write wait
    parameter int unsigned RETIRE_READ_CYCLES = 1024,
    parameter int unsigned RETIRE_WRITE_CYCLES = 1024,
    parameter int unsigned RETIRE_ARRAY_WAIT = 64
) (
    input logic       clk_i,
    input logic       rst_ni,
    input slice_cfg_t cfg_i,

    // Allocation by the arbiter
    input  logic                          alloc_valid_i,
    input  tracker_alloc_t                alloc_i,
    output logic           [TRACKERS-1:0] free_o,
    output logic                          retire_valid_o,
    output agent_id_t                     retire_agent_o,
    output tracker_id_t                   retire_tracker_o,
    output maint_done_t                   maint_done_o,

    // Tag pipe T5 and lock table
    input  lookup_result_t                result_i,
    input  logic           [TRACKERS-1:0] wake_i,
    output logic                          pass_request_valid_o,
    output pass_t                         pass_request_o,
    input  logic                          pass_request_ready_i,
    output logic                          release_valid_o,
    output lock_release_t                 release_o,

    // Snoop engine
    output logic           snoop_request_valid_o,
    output snoop_request_t snoop_request_o,
    input  logic           snoop_request_ready_i,
    input  logic           snoop_done_valid_i,
    input  snoop_done_t    snoop_done_i,

    // Data array
    output logic        data_write_valid_o,
    output data_write_t data_write_o,
    input  logic        data_write_ready_i,
    input  logic        data_write_done_valid_i,
    input  tracker_id_t data_write_done_tracker_i,
    output logic        data_read_valid_o,
    output data_read_t  data_read_o,
    input  logic        data_read_ready_i,

    // Memory reads
    output logic           mem_read_valid_o,
    output mem_read_t      mem_read_o,
    input  logic           mem_read_ready_i,
    input  logic           mem_read_done_valid_i,
    input  mem_read_done_t mem_read_done_i,

    // Line buffer write port: 0 snoop data, 1 data array, 2 AXI R
    input  logic           [2:0] linebuf_write_valid_i,
    input  linebuf_write_t [2:0] linebuf_write_i,
    output logic           [2:0] linebuf_write_ready_o,

    // Write data and CompAck from the agents; an atomic's operand beat goes
    // to the atomics unit instead of the line buffer
    input  logic        wdat_valid_i,
    input  slice_wdat_t wdat_i,
    output logic        wdat_take_o,
    output logic        wdat_operand_o,
    input  logic        srsp_valid_i,
    input  slice_srsp_t srsp_i,

    // Handshakes at the agent ports of RSP and last RDAT beats that ask for
    // an answer, registered at the slice's edge, and the snoop slots whose
    // snoops are not all taken yet
    input taken_t      [NumAgents-1:0] rsp_taken_i,
    input rdat_taken_t [NumAgents-1:0] rdat_taken_i,
    input logic        [ TRACKERS-1:0] snoop_take_wait_i,

    // Cores that still owe each snoop slot an answer after a timeout, and a
    // stash accept that came after its slot timed out
    input core_vec_t   [TRACKERS-1:0] snoop_owed_cores_i,
    input logic                       late_accept_valid_i,
    input tracker_id_t                late_accept_tracker_i,

    // Beat 0 of a line entered the response queue
    input logic         data_queued_valid_i,
    input rdat_header_t data_queued_i,

    // RSP toward the router
    output agent_vec_t rsp_pending_o,
    input  grant_t     rsp_grant_i,
    output logic       rsp_valid_o,
    output slice_rsp_t rsp_o,

    // Writeback buffer
    output logic     wb_commit_valid_o,
    output wb_id_t   wb_commit_id_o,
    output logic     wb_commit_drop_o,
    input  logic     wb_done_valid_i,
    input  wb_done_t wb_done_i,

    // Writeback entries for clean operations
    output logic        wb_request_valid_o,
    output wb_request_t wb_request_o,
    input  logic        wb_request_ready_i,
    input  wb_id_t      wb_request_id_i,

    output error_event_t error_event_o
);

  // ---------------------------------------------------------------------
  // Per-tracker signals
  // ---------------------------------------------------------------------

  logic           [TRACKERS-1:0]      alloc_hit;
  logic           [TRACKERS-1:0]      result_hit;
  agent_id_t      [TRACKERS-1:0]      agent;

  logic           [TRACKERS-1:0]      pass_request;
  logic           [TRACKERS-1:0]      pass_complete;
  pass_t          [TRACKERS-1:0]      pass_data;
  logic           [TRACKERS-1:0]      pass_issued;

  logic           [TRACKERS-1:0]      release_request;
  lock_release_t  [TRACKERS-1:0]      release_data;
  logic           [TRACKERS-1:0]      release_issued;
  logic           [TRACKERS-1:0]      unused_release_pending;
  logic           [TRACKERS-1:0]      release_queued;
  logic           [TRACKERS-1:0]      retire_pending;
  logic           [TRACKERS-1:0]      entry_free;

  logic           [TRACKERS-1:0]      retire_request;
  logic           [TRACKERS-1:0]      retire_maint;
  logic           [TRACKERS-1:0]      retire_error;
  logic           [TRACKERS-1:0]      retire_issued;

  logic           [TRACKERS-1:0]      snoop_request;
  snoop_request_t [TRACKERS-1:0]      snoop_data;
  logic           [TRACKERS-1:0]      snoop_issued;
  logic           [TRACKERS-1:0]      snoop_done;
  logic           [TRACKERS-1:0]      entry_snoop_request;
  snoop_request_t [TRACKERS-1:0]      entry_snoop_data;
  logic           [TRACKERS-1:0]      entry_snoop_done;

  logic           [TRACKERS-1:0]      mem_request;
  mem_read_t      [TRACKERS-1:0]      mem_data;
  logic           [TRACKERS-1:0]      mem_issued;
  logic           [TRACKERS-1:0]      mem_done;

  logic           [TRACKERS-1:0]      read_request;
  data_read_t     [TRACKERS-1:0]      read_data;
  logic           [TRACKERS-1:0]      read_issued;
  logic           [TRACKERS-1:0]      read_accepted;

  logic           [TRACKERS-1:0]      write_request;
  data_write_t    [TRACKERS-1:0]      write_data;
  logic           [TRACKERS-1:0]      write_issued;
  logic           [TRACKERS-1:0]      write_done;
  logic           [TRACKERS-1:0]      entry_write_request;
  data_write_t    [TRACKERS-1:0]      entry_write_data;
  logic           [TRACKERS-1:0]      entry_write_done;

  logic           [TRACKERS-1:0]      offer_valid;
  stash_offer_t   [TRACKERS-1:0]      offer_data;
  logic           [TRACKERS-1:0]      stash_accept;
  logic           [TRACKERS-1:0]      stash_finished;
  logic           [TRACKERS-1:0]      stash_timed_out;
  logic           [TRACKERS-1:0]      stash_owed;
  logic           [TRACKERS-1:0]      stash_snoop_request;
  snoop_request_t [TRACKERS-1:0]      stash_snoop_data;
  logic           [TRACKERS-1:0]      stash_snoop_open;
  logic           [TRACKERS-1:0]      stash_snoop_done;
  logic           [TRACKERS-1:0]      stash_write_request;
  data_write_t    [TRACKERS-1:0]      stash_write_data;
  logic           [TRACKERS-1:0]      stash_write_open;
  logic           [TRACKERS-1:0]      stash_write_done;
  logic           [TRACKERS-1:0]      stash_data_queued;
  logic           [TRACKERS-1:0]      stash_late_accept;
  logic           [TRACKERS-1:0]      stash_ack_taken;
  logic           [TRACKERS-1:0]      stash_ack_waiting;
  logic           [TRACKERS-1:0]      stash_ack_expired;
  logic                               stash_ack_expected;
  logic           [TRACKERS-1:0]      snoop_owed;
  logic           [TRACKERS-1:0]      data_queued;

  logic           [TRACKERS-1:0]      linebuf_hit;
  logic           [TRACKERS-1:0][1:0] wdat_open;
  logic           [TRACKERS-1:0]      wdat_operand;
  logic           [TRACKERS-1:0]      operand_hit;
  logic           [TRACKERS-1:0]      ack_open;
  agent_id_t      [TRACKERS-1:0]      ack_agent;
  logic           [TRACKERS-1:0]      ack;
  logic           [TRACKERS-1:0]      take_wait;
  logic           [TRACKERS-1:0]      stash_take_wait;
  logic           [TRACKERS-1:0]      held;
  logic                               slice_held;

  logic           [TRACKERS-1:0][1:0] wdat_owed;
  logic           [TRACKERS-1:0]      ack_owed;
  logic           [TRACKERS-1:0]      wdat_late;
  logic           [TRACKERS-1:0]      ack_late;

  logic           [TRACKERS-1:0]      wb_request;
  wb_request_t    [TRACKERS-1:0]      wb_data;
  logic           [TRACKERS-1:0]      wb_issued;
  logic           [TRACKERS-1:0]      wb_granted;
  logic           [TRACKERS-1:0]      wb_done;

  logic           [TRACKERS-1:0]      rsp_request;
  slice_rsp_t     [TRACKERS-1:0]      rsp_data;
  logic           [TRACKERS-1:0]      rsp_issued;

  logic           [TRACKERS-1:0]      commit_request;
  wb_id_t         [TRACKERS-1:0]      commit_id;
  logic           [TRACKERS-1:0]      commit_drop;
  logic           [TRACKERS-1:0]      commit_issued;

  logic           [TRACKERS-1:0]      record_request;
  error_event_t   [TRACKERS-1:0]      record_data;
  logic           [TRACKERS-1:0]      record_issued;
  logic           [TRACKERS-1:0]      record_queued;

  // Line buffer write port, chosen below
  logic                               linebuf_we;
  tracker_id_t                        linebuf_tracker;
  logic                               linebuf_beat;
  logic                               linebuf_error;
  beat_t                              linebuf_wdata;
  logic                               linebuf_we_q;
  tracker_id_t                        linebuf_tracker_q;
  logic                               linebuf_beat_q;
  logic                               linebuf_error_q;
  beat_t                              linebuf_wdata_q;

  // Handshake reports padded to every agent ID, so that a read by a
  // tracker's agent never passes the last agent
  localparam int unsigned AgentSlots = 1 << AgentW;

  taken_t      [AgentSlots-1:0] rsp_taken_at;
  rdat_taken_t [AgentSlots-1:0] rdat_taken_at;

  for (genvar a = 0; a < AgentSlots; a++) begin : g_taken_view
    if (a < NumAgents) begin : g_live
      assign rsp_taken_at[a]  = rsp_taken_i[a];
      assign rdat_taken_at[a] = rdat_taken_i[a];
    end else begin : g_pad
      assign rsp_taken_at[a]  = '0;
      assign rdat_taken_at[a] = '0;
    end
  end

  // ---------------------------------------------------------------------
  // Trackers
  // ---------------------------------------------------------------------

  for (genvar t = 0; t < TRACKERS; t++) begin : g_tracker
    assign alloc_hit[t] = alloc_valid_i && (alloc_i.tracker == tracker_id_t'(unsigned'(t)));
    assign result_hit[t] = result_i.valid && (result_i.kind != PassInit)
        && (result_i.tracker == tracker_id_t'(unsigned'(t)));
    assign snoop_done[t] = snoop_done_valid_i && (snoop_done_i.tracker == tracker_id_t'(unsigned'(t)));
    assign mem_done[t] = mem_read_done_valid_i && (mem_read_done_i.tracker == tracker_id_t'(unsigned'(t)));
    assign write_done[t] = data_write_done_valid_i
        && (data_write_done_tracker_i == tracker_id_t'(unsigned'(t)));
    assign linebuf_hit[t] = linebuf_we_q && (linebuf_tracker_q == tracker_id_t'(unsigned'(t)));
    assign wb_granted[t] = wb_request_valid_o && wb_request_ready_i
        && (wb_request_o.tracker == tracker_id_t'(unsigned'(t)));
    assign wb_done[t] = wb_done_valid_i && wb_done_i.notify
        && (wb_done_i.tracker == tracker_id_t'(unsigned'(t)));
    assign snoop_owed[t] = (snoop_owed_cores_i[t] != '0);
    assign data_queued[t] = data_queued_valid_i
        && (data_queued_i.handle.tracker == tracker_id_t'(unsigned'(t)));
    assign stash_data_queued[t] = data_queued[t] && data_queued_i.stash;
    assign stash_late_accept[t] = late_accept_valid_i
        && (late_accept_tracker_i == tracker_id_t'(unsigned'(t)));

    smn_tracker_entry #(
        .SLICE_INDEX (SLICE_INDEX),
        .INDEX       (t),
        .TRACKERS    (TRACKERS),
        .READ_CYCLES (RETIRE_READ_CYCLES),
        .WRITE_CYCLES(RETIRE_WRITE_CYCLES),
        .ARRAY_WAIT  (RETIRE_ARRAY_WAIT)
    ) u_entry (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .timeout_i          (cfg_i.timeout),
        .alloc_i            (alloc_hit[t]),
        .alloc_data_i       (alloc_i),
        .result_i           (result_hit[t]),
        .result_data_i      (result_i),
        .wake_i             (wake_i[t]),
        .free_o             (entry_free[t]),
        .agent_o            (agent[t]),
        .pass_request_o     (pass_request[t]),
        .pass_complete_o    (pass_complete[t]),
        .pass_o             (pass_data[t]),
        .pass_issued_i      (pass_issued[t]),
        .release_request_o  (release_request[t]),
        .release_o          (release_data[t]),
        .release_issued_i   (release_issued[t]),
        .retire_request_o   (retire_request[t]),
        .retire_maint_o     (retire_maint[t]),
        .retire_error_o     (retire_error[t]),
        .retire_issued_i    (retire_issued[t]),
        .snoop_request_o    (entry_snoop_request[t]),
        .snoop_o            (entry_snoop_data[t]),
        .snoop_issued_i     (snoop_issued[t] && entry_snoop_request[t]),
        .snoop_done_i       (entry_snoop_done[t]),
        .snoop_done_data_i  (snoop_done_i),
        .offer_valid_o      (offer_valid[t]),
        .offer_o            (offer_data[t]),
        .stash_accept_i     (stash_accept[t]),
        .stash_finished_i   (stash_finished[t]),
        .stash_timed_out_i  (stash_timed_out[t]),
        .stash_owed_i       (stash_owed[t]),
        .stash_taken_i      (stash_ack_taken[t]),
        .stash_waiting_i    (stash_ack_waiting[t]),
        .stash_expired_o    (stash_ack_expired[t]),
        .mem_request_o      (mem_request[t]),
        .mem_o              (mem_data[t]),
        .mem_issued_i       (mem_issued[t]),
        .mem_done_i         (mem_done[t]),
        .mem_error_i        (mem_read_done_i.error),
        .read_request_o     (read_request[t]),
        .read_o             (read_data[t]),
        .read_issued_i      (read_issued[t]),
        .read_accepted_i    (read_accepted[t]),
        .write_request_o    (entry_write_request[t]),
        .write_o            (entry_write_data[t]),
        .write_issued_i     (write_issued[t] && entry_write_request[t]),
        .write_done_i       (entry_write_done[t]),
        .data_queued_i      (data_queued[t] && !data_queued_i.stash),
        .data_queued_data_i (data_queued_i),
        .linebuf_write_i    (linebuf_hit[t]),
        .linebuf_beat_i     (linebuf_beat_q),
        .linebuf_error_i    (linebuf_error_q),
        .wdat_open_o        (wdat_open[t]),
        .wdat_operand_o     (wdat_operand[t]),
        .operand_write_i    (operand_hit[t]),
        .ack_open_o         (ack_open[t]),
        .ack_agent_o        (ack_agent[t]),
        .ack_i              (ack[t]),
        .rsp_taken_i        (rsp_taken_at[agent[t]]),
        .rdat_taken_i       (rdat_taken_at[agent[t]]),
        .take_wait_o        (take_wait[t]),
        .held_i             (held[t]),
        .slice_held_i       (slice_held),
        .wdat_owed_o        (wdat_owed[t]),
        .ack_owed_o         (ack_owed[t]),
        .wdat_late_i        (wdat_late[t]),
        .wdat_late_beat_i   (wdat_i.wdat.beat),
        .ack_late_i         (ack_late[t]),
        .snoop_owed_i       (snoop_owed[t]),
        .wb_request_o       (wb_request[t]),
        .wb_o               (wb_data[t]),
        .wb_request_issued_i(wb_issued[t]),
        .wb_granted_i       (wb_granted[t]),
        .wb_granted_id_i    (wb_request_id_i),
        .wb_done_i          (wb_done[t]),
        .wb_error_i         (wb_done_i.error),
        .rsp_request_o      (rsp_request[t]),
        .rsp_o              (rsp_data[t]),
        .rsp_issued_i       (rsp_issued[t]),
        .commit_request_o   (commit_request[t]),
        .commit_id_o        (commit_id[t]),
        .commit_drop_o      (commit_drop[t]),
        .commit_issued_i    (commit_issued[t]),
        .record_request_o   (record_request[t]),
        .record_o           (record_data[t]),
        .record_issued_i    (record_issued[t])
    );
  end

  // ---------------------------------------------------------------------
  // Stash offers
  // ---------------------------------------------------------------------

  // An offer goes out through its tracker's snoop slot and write request, so
  // it keeps the tracker's place in both round robins. The two never ask at
  // once: the offer starts after the tracker's own snoops and line write.
  smn_stash #(
      .TRACKERS(TRACKERS)
  ) u_stash (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .offer_valid_i    (offer_valid),
      .offer_i          (offer_data),
      .accept_o         (stash_accept),
      .finished_o       (stash_finished),
      .timed_out_o      (stash_timed_out),
      .owed_o           (stash_owed),
      .snoop_request_o  (stash_snoop_request),
      .snoop_o          (stash_snoop_data),
      .snoop_issued_i   (snoop_issued & stash_snoop_request),
      .snoop_open_o     (stash_snoop_open),
      .snoop_done_i     (stash_snoop_done),
      .snoop_done_data_i(snoop_done_i),
      .snoop_owed_i     (snoop_owed_cores_i),
      .late_accept_i    (stash_late_accept),
      .write_request_o  (stash_write_request),
      .write_o          (stash_write_data),
      .write_issued_i   (write_issued & stash_write_request),
      .write_open_o     (stash_write_open),
      .write_done_i     (stash_write_done),
      .data_queued_i    (stash_data_queued),
      .rdat_taken_i     (rdat_taken_i),
      .take_wait_o      (stash_take_wait),
      .ack_taken_o      (stash_ack_taken),
      .ack_waiting_o    (stash_ack_waiting),
      .ack_expired_i    (stash_ack_expired),
      .srsp_valid_i     (srsp_valid_i),
      .srsp_i           (srsp_i),
      .ack_expected_o   (stash_ack_expected)
  );

  // Waits on a take, which the retirement bound leaves out
  assign held = snoop_take_wait_i | stash_take_wait;
  assign slice_held = |(take_wait | held);

  for (genvar t = 0; t < TRACKERS; t++) begin : g_stash_mux
    assign snoop_request[t] = entry_snoop_request[t] || stash_snoop_request[t];
    assign snoop_data[t] = stash_snoop_request[t] ? stash_snoop_data[t] : entry_snoop_data[t];
    assign entry_snoop_done[t] = snoop_done[t] && !stash_snoop_open[t];
    assign stash_snoop_done[t] = snoop_done[t] && stash_snoop_open[t];
    assign write_request[t] = entry_write_request[t] || stash_write_request[t];
    assign write_data[t] = stash_write_request[t] ? stash_write_data[t] : entry_write_data[t];
    assign entry_write_done[t] = write_done[t] && !stash_write_open[t];
    assign stash_write_done[t] = write_done[t] && stash_write_open[t];
  end

  // ---------------------------------------------------------------------
  // Shared ports
  // ---------------------------------------------------------------------

  // A release or retirement can wait a few cycles in its group's slot after
  // the tracker has gone idle. The tracker is not offered for allocation
  // until both have left, or they would count against its next flow. Both
  // terms come from flops, because free_o runs on into the arbiter.
  assign free_o = entry_free & ~release_queued & ~retire_pending;

  smn_tracker_ports #(
      .TRACKERS(TRACKERS)
  ) u_ports (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .pass_request_i       (pass_request),
      .pass_complete_i      (pass_complete),
      .pass_i               (pass_data),
      .pass_issued_o        (pass_issued),
      .pass_request_valid_o (pass_request_valid_o),
      .pass_request_o       (pass_request_o),
      .pass_request_ready_i (pass_request_ready_i),
      .release_request_i    (release_request),
      .release_i            (release_data),
      .release_issued_o     (release_issued),
      .release_pending_o    (unused_release_pending),
      .release_queued_o     (release_queued),
      .release_valid_o      (release_valid_o),
      .release_o            (release_o),
      .snoop_request_i      (snoop_request),
      .snoop_i              (snoop_data),
      .snoop_issued_o       (snoop_issued),
      .snoop_request_valid_o(snoop_request_valid_o),
      .snoop_request_o      (snoop_request_o),
      .snoop_request_ready_i(snoop_request_ready_i),
      .mem_request_i        (mem_request),
      .mem_i                (mem_data),
      .mem_issued_o         (mem_issued),
      .mem_read_valid_o     (mem_read_valid_o),
      .mem_read_o           (mem_read_o),
      .mem_read_ready_i     (mem_read_ready_i),
      .read_request_i       (read_request),
      .read_i               (read_data),
      .read_issued_o        (read_issued),
      .data_read_valid_o    (data_read_valid_o),
      .data_read_o          (data_read_o),
      .data_read_ready_i    (data_read_ready_i),
      .commit_request_i     (commit_request),
      .commit_id_i          (commit_id),
      .commit_drop_i        (commit_drop),
      .commit_issued_o      (commit_issued),
      .wb_commit_valid_o    (wb_commit_valid_o),
      .wb_commit_id_o       (wb_commit_id_o),
      .wb_commit_drop_o     (wb_commit_drop_o),
      .retire_request_i     (retire_request),
      .retire_maint_i       (retire_maint),
      .retire_error_i       (retire_error),
      .agent_i              (agent),
      .retire_issued_o      (retire_issued),
      .retire_pending_o     (retire_pending),
      .retire_valid_o       (retire_valid_o),
      .retire_agent_o       (retire_agent_o),
      .retire_tracker_o     (retire_tracker_o),
      .maint_done_o         (maint_done_o),
      .record_queued_i      (record_queued),
      .wb_request_i         (wb_request),
      .wb_i                 (wb_data),
      .wb_issued_o          (wb_issued),
      .wb_request_valid_o   (wb_request_valid_o),
      .wb_request_o         (wb_request_o),
      .wb_request_ready_i   (wb_request_ready_i)
  );

  // ---------------------------------------------------------------------
  // CompAck and write data from the agents
  // ---------------------------------------------------------------------

  logic wdat_request;
  logic wdat_take;
  logic operand_take;

  smn_tracker_answers #(
      .TRACKERS(TRACKERS)
  ) u_answers (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .agent_i                  (agent),
      .ack_open_i               (ack_open),
      .ack_agent_i              (ack_agent),
      .ack_owed_i               (ack_owed),
      .wdat_open_i              (wdat_open),
      .wdat_owed_i              (wdat_owed),
      .wdat_operand_i           (wdat_operand),
      .srsp_valid_i             (srsp_valid_i),
      .srsp_i                   (srsp_i),
      .stash_ack_expected_i     (stash_ack_expected),
      .ack_o                    (ack),
      .ack_late_o               (ack_late),
      .wdat_valid_i             (wdat_valid_i),
      .wdat_i                   (wdat_i),
      .wdat_request_o           (wdat_request),
      .wdat_take_o              (wdat_take),
      .wdat_operand_o           (operand_take),
      .operand_o                (operand_hit),
      .wdat_late_o              (wdat_late),
      .linebuf_pending_i        (linebuf_we_q),
      .linebuf_pending_tracker_i(linebuf_tracker_q),
      .linebuf_pending_beat_i   (linebuf_beat_q),
      .record_request_i         (record_request),
      .record_i                 (record_data),
      .record_issued_o          (record_issued),
      .record_queued_o          (record_queued),
      .error_event_o            (error_event_o)
  );

  assign wdat_take_o = wdat_take;
  assign wdat_operand_o = operand_take;

  // ---------------------------------------------------------------------
  // Line buffer
  // ---------------------------------------------------------------------

  // Request write data and snoop data share the slice's WDAT input, so they
  // never meet; the array and AXI R wait behind them in that order
  logic take_wdat;

  assign take_wdat = wdat_take && !operand_take;
  assign linebuf_write_ready_o[0] = 1'b1;
  assign linebuf_write_ready_o[1] = !wdat_request && !linebuf_write_valid_i[0];
  assign linebuf_write_ready_o[2] = linebuf_write_ready_o[1] && !linebuf_write_valid_i[1];

  always_comb begin
    linebuf_we = 1'b1;
    linebuf_tracker = '0;
    linebuf_beat = 1'b0;
    linebuf_error = 1'b0;
    linebuf_wdata = '0;
    if (take_wdat) begin
      linebuf_tracker = wdat_i.wdat.handle.tracker;
      linebuf_beat = wdat_i.wdat.beat;
      linebuf_wdata = wdat_i.wdat.data;
    end else if (linebuf_write_valid_i[0]) begin
      linebuf_tracker = linebuf_write_i[0].tracker;
      linebuf_beat = linebuf_write_i[0].beat;
      linebuf_error = linebuf_write_i[0].error;
      linebuf_wdata = linebuf_write_i[0].data;
    end else if (linebuf_write_valid_i[1] && linebuf_write_ready_o[1]) begin
      linebuf_tracker = linebuf_write_i[1].tracker;
      linebuf_beat = linebuf_write_i[1].beat;
      linebuf_error = linebuf_write_i[1].error;
      linebuf_wdata = linebuf_write_i[1].data;
    end else if (linebuf_write_valid_i[2] && linebuf_write_ready_o[2]) begin
      linebuf_tracker = linebuf_write_i[2].tracker;
      linebuf_beat = linebuf_write_i[2].beat;
      linebuf_error = linebuf_write_i[2].error;
      linebuf_wdata = linebuf_write_i[2].data;
    end else begin
      linebuf_we = 1'b0;
    end
  end

  // Beats reach the RAM a cycle after they arrive, because the inputs come
  // late in the cycle and the macro's data setup is long. A tracker counts
  // a beat only when it is written, and reads its line later still.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linebuf_we_q <= 1'b0;
    end else begin
      linebuf_we_q <= linebuf_we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (linebuf_we) begin
      linebuf_tracker_q <= linebuf_tracker;
      linebuf_beat_q <= linebuf_beat;
      linebuf_error_q <= linebuf_error;
      linebuf_wdata_q <= linebuf_wdata;
    end
  end

  smn_tracker_linebuf #(
      .TRACKERS(TRACKERS)
  ) u_linebuf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .we_i              (linebuf_we_q),
      .tracker_i         (linebuf_tracker_q),
      .beat_i            (linebuf_beat_q),
      .wdata_i           (linebuf_wdata_q),
      .write_request_i   (write_request),
      .write_i           (write_data),
      .write_issued_o    (write_issued),
      .data_write_valid_o(data_write_valid_o),
      .data_write_o      (data_write_o),
      .data_write_ready_i(data_write_ready_i)
  );

  // The array sees a read only when it takes it, and a fill is issued only
  // after that, so a victim's read is ahead of the fill in their bank
  for (genvar t = 0; t < TRACKERS; t++) begin : g_accepted
    assign read_accepted[t] = data_read_valid_o && data_read_ready_i
        && (data_read_o.tracker == tracker_id_t'(unsigned'(t)));
  end

  // ---------------------------------------------------------------------
  // RSP queue
  // ---------------------------------------------------------------------

  smn_tracker_rsp #(
      .TRACKERS(TRACKERS)
  ) u_rsp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (rsp_request),
      .message_i    (rsp_data),
      .issued_o     (rsp_issued),
      .rsp_pending_o(rsp_pending_o),
      .rsp_grant_i  (rsp_grant_i),
      .rsp_valid_o  (rsp_valid_o),
      .rsp_o        (rsp_o)
  );

  // Only clean operations ask for a notice
  logic unused_inputs;
  assign unused_inputs = ^{wb_done_i, cfg_i};

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------

  `SMN_ASSERT(AllocInRange, alloc_valid_i |-> 32'(alloc_i.tracker) < TRACKERS)
  `SMN_ASSERT(ResultInRange,
              result_i.valid && result_i.kind != PassInit |-> 32'(result_i.tracker) < TRACKERS)
  `SMN_ASSERT(SnoopDoneInRange, snoop_done_valid_i |-> 32'(snoop_done_i.tracker) < TRACKERS)
  `SMN_ASSERT(MemDoneInRange, mem_read_done_valid_i |-> 32'(mem_read_done_i.tracker) < TRACKERS)
  `SMN_ASSERT(WriteDoneInRange,
              data_write_done_valid_i |-> 32'(data_write_done_tracker_i) < TRACKERS)
  `SMN_ASSERT(LinebufInRange0,
              linebuf_write_valid_i[0] |-> 32'(linebuf_write_i[0].tracker) < TRACKERS)
  `SMN_ASSERT(LinebufInRange1,
              linebuf_write_valid_i[1] |-> 32'(linebuf_write_i[1].tracker) < TRACKERS)
  `SMN_ASSERT(LinebufInRange2,
              linebuf_write_valid_i[2] |-> 32'(linebuf_write_i[2].tracker) < TRACKERS)
  `SMN_ASSERT(SnoopDataNotWithWdat, !(wdat_request && linebuf_write_valid_i[0]))
  `SMN_ASSERT(
      ArrayBeatHeld,
      linebuf_write_valid_i[1] && !linebuf_write_ready_o[1] |=> linebuf_write_valid_i[1] && $stable
      (linebuf_write_i[1]))
  `SMN_ASSERT(
      MemoryBeatHeld,
      linebuf_write_valid_i[2] && !linebuf_write_ready_o[2] |=> linebuf_write_valid_i[2] && $stable
      (linebuf_write_i[2]))
  `SMN_ASSERT(WakeKnown, !$isunknown(wake_i))
  `SMN_ASSERT_KNOWN(AllocValidKnown, alloc_valid_i)
  `SMN_ASSERT_KNOWN(ResultValidKnown, result_i.valid)
  `SMN_ASSERT_VALID_KNOWN(AllocKnown, alloc_valid_i, alloc_i)
  `SMN_ASSERT_VALID_KNOWN(ResultKnown, result_i.valid, result_i.kind)
  `SMN_ASSERT(SnoopAskedOnce, (entry_snoop_request & stash_snoop_request) == '0)
  `SMN_ASSERT(WriteAskedOnce, (entry_write_request & stash_write_request) == '0)
  `SMN_ASSERT(LateAcceptTrackerInRange,
              late_accept_valid_i |-> 32'(late_accept_tracker_i) < TRACKERS)
  `SMN_ASSERT(DataQueuedTrackerInRange,
              data_queued_valid_i |-> 32'(data_queued_i.handle.tracker) < TRACKERS)
  `SMN_ASSERT(WbDoneHasTracker,
              wb_done_valid_i && wb_done_i.notify |-> 32'(wb_done_i.tracker) < TRACKERS)

endmodule
