// Transaction trackers of one slice
//
// TRACKERS copies of smn_tracker_entry run the flows. This module steers the
// inputs to them by tracker index, picks round robin among their requests for
// each shared port, holds the line buffers in one 1R1W RAM (two rows per
// tracker) and keeps the slice's RSP queue as one pending message per tracker,
// offered to the router per destination.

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

    // Snoop slots that still wait for answers after a timeout
    input logic [TRACKERS-1:0] snoop_owed_i,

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

  localparam int unsigned TrackerBits = (TRACKERS > 1) ? unsigned'($clog2(TRACKERS)) : 1;
  localparam int unsigned RowW = TrackerBits + 1;
  localparam int unsigned WriteSlots = 2;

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

  logic           [TRACKERS-1:0]      retire_request;
  logic           [TRACKERS-1:0]      retire_maint;
  logic           [TRACKERS-1:0]      retire_error;
  logic           [TRACKERS-1:0]      retire_issued;

  logic           [TRACKERS-1:0]      snoop_request;
  snoop_request_t [TRACKERS-1:0]      snoop_data;
  logic           [TRACKERS-1:0]      snoop_issued;
  logic           [TRACKERS-1:0]      snoop_done;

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

  logic           [TRACKERS-1:0]      linebuf_hit;
  logic           [TRACKERS-1:0][1:0] wdat_open;
  logic           [TRACKERS-1:0]      wdat_operand;
  logic           [TRACKERS-1:0]      operand_hit;
  logic           [TRACKERS-1:0]      ack_open;
  agent_id_t      [TRACKERS-1:0]      ack_agent;
  logic           [TRACKERS-1:0]      ack;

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
        .free_o             (free_o[t]),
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
        .snoop_request_o    (snoop_request[t]),
        .snoop_o            (snoop_data[t]),
        .snoop_issued_i     (snoop_issued[t]),
        .snoop_done_i       (snoop_done[t]),
        .snoop_done_data_i  (snoop_done_i),
        .mem_request_o      (mem_request[t]),
        .mem_o              (mem_data[t]),
        .mem_issued_i       (mem_issued[t]),
        .mem_done_i         (mem_done[t]),
        .mem_error_i        (mem_read_done_i.error),
        .read_request_o     (read_request[t]),
        .read_o             (read_data[t]),
        .read_issued_i      (read_issued[t]),
        .read_accepted_i    (read_accepted[t]),
        .write_request_o    (write_request[t]),
        .write_o            (write_data[t]),
        .write_issued_i     (write_issued[t]),
        .write_done_i       (write_done[t]),
        .linebuf_write_i    (linebuf_hit[t]),
        .linebuf_beat_i     (linebuf_beat_q),
        .linebuf_error_i    (linebuf_error_q),
        .wdat_open_o        (wdat_open[t]),
        .wdat_operand_o     (wdat_operand[t]),
        .operand_write_i    (operand_hit[t]),
        .ack_open_o         (ack_open[t]),
        .ack_agent_o        (ack_agent[t]),
        .ack_i              (ack[t]),
        .wdat_owed_o        (wdat_owed[t]),
        .ack_owed_o         (ack_owed[t]),
        .wdat_late_i        (wdat_late[t]),
        .wdat_late_beat_i   (wdat_i.wdat.beat),
        .ack_late_i         (ack_late[t]),
        .snoop_owed_i       (snoop_owed_i[t]),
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

  // Padded views, so that a read by a tracker or agent index never passes the
  // last entry
  localparam int unsigned Slots = 1 << TrackerBits;
  localparam int unsigned AgentSlots = 1 << AgentW;

  logic         [Slots-1:0]      ack_open_at;
  logic         [Slots-1:0]      ack_owed_at;
  agent_id_t    [Slots-1:0]      ack_agent_at;
  logic         [Slots-1:0][1:0] wdat_open_at;
  logic         [Slots-1:0][1:0] wdat_owed_at;
  logic         [Slots-1:0]      wdat_operand_at;
  agent_id_t    [Slots-1:0]      agent_at;
  data_write_t  [Slots-1:0]      write_data_at;
  error_event_t [Slots-1:0]      record_data_at;

  for (genvar t = 0; t < Slots; t++) begin : g_view
    if (t < TRACKERS) begin : g_live
      assign ack_open_at[t] = ack_open[t];
      assign ack_owed_at[t] = ack_owed[t];
      assign ack_agent_at[t] = ack_agent[t];
      assign wdat_open_at[t] = wdat_open[t];
      assign wdat_owed_at[t] = wdat_owed[t];
      assign wdat_operand_at[t] = wdat_operand[t];
      assign agent_at[t] = agent[t];
      assign write_data_at[t] = write_data[t];
      assign record_data_at[t] = record_data[t];
    end else begin : g_pad
      assign ack_open_at[t] = 1'b0;
      assign ack_owed_at[t] = 1'b0;
      assign ack_agent_at[t] = '0;
      assign wdat_open_at[t] = '0;
      assign wdat_owed_at[t] = '0;
      assign wdat_operand_at[t] = 1'b0;
      assign agent_at[t] = '0;
      assign write_data_at[t] = '0;
      assign record_data_at[t] = '0;
    end
  end

  // ---------------------------------------------------------------------
  // Shared ports
  // ---------------------------------------------------------------------

  // Completion passes go ahead of retries
  logic [TRACKERS-1:0] pass_candidates;

  assign pass_candidates = |(pass_request & pass_complete) ? (pass_request & pass_complete)
      : pass_request;

  smn_tracker_port #(
      .T(pass_t),
      .N(TRACKERS)
  ) u_pass_port (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(pass_candidates),
      .data_i   (pass_data),
      .issued_o (pass_issued),
      .valid_o  (pass_request_valid_o),
      .data_o   (pass_request_o),
      .ready_i  (pass_request_ready_i)
  );

  smn_tracker_port #(
      .T(lock_release_t),
      .N(TRACKERS)
  ) u_release_port (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(release_request),
      .data_i   (release_data),
      .issued_o (release_issued),
      .valid_o  (release_valid_o),
      .data_o   (release_o),
      .ready_i  (1'b1)
  );

  smn_tracker_port #(
      .T(snoop_request_t),
      .N(TRACKERS)
  ) u_snoop_port (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(snoop_request),
      .data_i   (snoop_data),
      .issued_o (snoop_issued),
      .valid_o  (snoop_request_valid_o),
      .data_o   (snoop_request_o),
      .ready_i  (snoop_request_ready_i)
  );

  smn_tracker_port #(
      .T(mem_read_t),
      .N(TRACKERS)
  ) u_mem_port (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(mem_request),
      .data_i   (mem_data),
      .issued_o (mem_issued),
      .valid_o  (mem_read_valid_o),
      .data_o   (mem_read_o),
      .ready_i  (mem_read_ready_i)
  );

  smn_tracker_port #(
      .T(data_read_t),
      .N(TRACKERS)
  ) u_read_port (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(read_request),
      .data_i   (read_data),
      .issued_o (read_issued),
      .valid_o  (data_read_valid_o),
      .data_o   (data_read_o),
      .ready_i  (data_read_ready_i)
  );

  logic [TRACKERS-1:0][WbIdW:0] commit_data;
  logic [WbIdW:0] commit_out;

  for (genvar t = 0; t < TRACKERS; t++) begin : g_commit
    assign commit_data[t] = {commit_drop[t], commit_id[t]};
  end

  smn_tracker_port #(
      .T(logic [WbIdW:0]),
      .N(TRACKERS)
  ) u_commit_port (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(commit_request),
      .data_i   (commit_data),
      .issued_o (commit_issued),
      .valid_o  (wb_commit_valid_o),
      .data_o   (commit_out),
      .ready_i  (1'b1)
  );

  assign {wb_commit_drop_o, wb_commit_id_o} = commit_out;

  // A tracker retires toward its agent's allowance once its final RSP has
  // left, which may be after its locks are released. A maintenance tracker
  // reports the end of its step to the flush engine instead.
  typedef struct packed {
    logic        maint;
    logic        error;
    agent_id_t   agent;
    tracker_id_t tracker;
  } retire_t;

  retire_t [TRACKERS-1:0] retire_data;
  retire_t                retire_out;
  logic                   retire_any;

  for (genvar t = 0; t < TRACKERS; t++) begin : g_retire
    assign retire_data[t] = '{
            maint: retire_maint[t],
            error: retire_error[t],
            agent: agent[t],
            tracker: tracker_id_t'(unsigned'(t))
        };
  end

  smn_tracker_port #(
      .T(retire_t),
      .N(TRACKERS)
  ) u_retire_port (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(retire_request),
      .data_i   (retire_data),
      .issued_o (retire_issued),
      .valid_o  (retire_any),
      .data_o   (retire_out),
      .ready_i  (1'b1)
  );

  assign retire_valid_o = retire_any && !retire_out.maint;
  assign retire_agent_o = retire_out.agent;
  assign retire_tracker_o = retire_out.tracker;
  assign maint_done_o = '{valid: retire_any && retire_out.maint, err: retire_out.error};

  smn_tracker_port #(
      .T(wb_request_t),
      .N(TRACKERS)
  ) u_wb_port (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(wb_request),
      .data_i   (wb_data),
      .issued_o (wb_issued),
      .valid_o  (wb_request_valid_o),
      .data_o   (wb_request_o),
      .ready_i  (wb_request_ready_i)
  );

  // ---------------------------------------------------------------------
  // CompAck and write data from the agents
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
  assign unexpected_srsp = srsp_mine && (!ack_expected || ack_malformed);

  for (genvar t = 0; t < TRACKERS; t++) begin : g_ack
    assign ack[t] = srsp_mine && ack_expected && (ack_tracker == tracker_id_t'(unsigned'(t)));
    assign ack_late[t] = srsp_mine && !ack_expected && ack_is_late
        && (ack_tracker == tracker_id_t'(unsigned'(t)));
  end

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

  assign wdat_in_flight = linebuf_we_q && (linebuf_tracker_q == wdat_tracker)
      && (linebuf_beat_q == wdat_i.wdat.beat) && !wdat_operand_at[TrackerBits'(wdat_tracker)];
  assign wdat_expected = wdat_from_agent && !wdat_in_flight
      && wdat_open_at[TrackerBits'(wdat_tracker)][wdat_i.wdat.beat];
  assign wdat_is_late = wdat_from_agent
      && wdat_owed_at[TrackerBits'(wdat_tracker)][wdat_i.wdat.beat];
  assign unexpected_wdat = wdat_mine && !wdat_expected;

  for (genvar t = 0; t < TRACKERS; t++) begin : g_late
    assign wdat_late[t] = unexpected_wdat && wdat_is_late
        && (wdat_tracker == tracker_id_t'(unsigned'(t)));
  end

  // ---------------------------------------------------------------------
  // Line buffer
  // ---------------------------------------------------------------------

  // Request write data and snoop data share the slice's WDAT input, so they
  // never meet; the array and AXI R wait behind them in that order
  logic take_wdat;
  logic take_operand;

  assign take_wdat = wdat_mine && wdat_expected && !wdat_operand_at[TrackerBits'(wdat_tracker)];
  assign take_operand = wdat_mine && wdat_expected && wdat_operand_at[TrackerBits'(wdat_tracker)];
  assign wdat_take_o = wdat_mine && wdat_expected;
  assign wdat_operand_o = take_operand;

  for (genvar t = 0; t < TRACKERS; t++) begin : g_operand
    assign operand_hit[t] = take_operand && (wdat_tracker == tracker_id_t'(unsigned'(t)));
  end
  assign linebuf_write_ready_o[0] = 1'b1;
  assign linebuf_write_ready_o[1] = !wdat_mine && !linebuf_write_valid_i[0];
  assign linebuf_write_ready_o[2] = linebuf_write_ready_o[1] && !linebuf_write_valid_i[1];

  always_comb begin
    linebuf_we = 1'b1;
    linebuf_tracker = '0;
    linebuf_beat = 1'b0;
    linebuf_error = 1'b0;
    linebuf_wdata = '0;
    if (take_wdat) begin
      linebuf_tracker = wdat_tracker;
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

  logic             linebuf_re;
  logic  [RowW-1:0] linebuf_raddr;
  beat_t            linebuf_rdata;

  smn_ram_1r1w #(
      .WIDTH(BeatW),
      .DEPTH(TRACKERS * 2)
  ) u_linebuf (
      .clk_i  (clk_i),
      .we_i   (linebuf_we_q),
      .waddr_i({linebuf_tracker_q[TrackerBits-1:0], linebuf_beat_q}),
      .wdata_i(linebuf_wdata_q),
      .re_i   (linebuf_re),
      .raddr_i(linebuf_raddr),
      .rdata_o(linebuf_rdata)
  );

  // ---------------------------------------------------------------------
  // Line buffer reads into data writes
  // ---------------------------------------------------------------------

  // A line is read as beat 0, then beat 1, and pushed with both; a new line
  // starts only while the output queue has a slot for it
  logic                          write_slot;
  logic                          write_start;
  logic        [   TRACKERS-1:0] write_grant;
  logic        [TrackerBits-1:0] write_index;
  logic                          write_any;
  logic                          stage1_valid_q;
  logic        [TrackerBits-1:0] stage1_tracker_q;
  data_write_t                   stage1_info_q;
  logic                          stage2_valid_q;
  data_write_t                   stage2_info_q;
  beat_t                         stage2_beat0_q;
  logic                          queue_full;
  logic                          queue_empty;
  logic        [            1:0] queue_count;
  data_write_t                   queue_in;
  logic                          queue_pop;

  assign write_slot = !stage1_valid_q && (32'(queue_count) + 32'(stage2_valid_q) < WriteSlots);

  smn_rr_arb #(
      .N(TRACKERS)
  ) u_write_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (write_request),
      .advance_i    (write_slot),
      .grant_o      (write_grant),
      .grant_index_o(write_index),
      .valid_o      (write_any)
  );

  assign write_start = write_slot && write_any;
  assign write_issued = write_slot ? write_grant : '0;

  assign linebuf_re = write_start || stage1_valid_q;
  assign linebuf_raddr = stage1_valid_q ? {stage1_tracker_q, 1'b1} : {write_index, 1'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= write_start;
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_start) begin
      stage1_tracker_q <= write_index;
      stage1_info_q <= write_data_at[write_index];
    end
    if (stage1_valid_q) begin
      stage2_info_q  <= stage1_info_q;
      stage2_beat0_q <= linebuf_rdata;
    end
  end

  always_comb begin
    queue_in = stage2_info_q;
    queue_in.data = {linebuf_rdata, stage2_beat0_q};
  end

  assign queue_pop = data_write_valid_o && data_write_ready_i;

  smn_fifo #(
      .T    (data_write_t),
      .DEPTH(WriteSlots)
  ) u_write_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (stage2_valid_q),
      .data_i (queue_in),
      .full_o (queue_full),
      .pop_i  (queue_pop),
      .data_o (data_write_o),
      .empty_o(queue_empty),
      .count_o(queue_count)
  );

  assign data_write_valid_o = !queue_empty;

  // The array sees a read only when it takes it, and a fill is issued only
  // after that, so a victim's read is ahead of the fill in their bank
  for (genvar t = 0; t < TRACKERS; t++) begin : g_accepted
    assign read_accepted[t] = data_read_valid_o && data_read_ready_i
        && (data_read_o.tracker == tracker_id_t'(unsigned'(t)));
  end

  // ---------------------------------------------------------------------
  // RSP queue
  // ---------------------------------------------------------------------

  // Each destination picks round robin among its trackers from a pointer of
  // its own, so a tracker waits at most TRACKERS - 1 grants to its agent
  function automatic logic [TRACKERS-1:0] pick_from(logic [TRACKERS-1:0] candidates,
                                                    logic [TrackerBits-1:0] start);
    logic [TRACKERS-1:0] upper;
    upper = candidates & ~((TRACKERS'(1'b1) << start) - TRACKERS'(1'b1));
    if (upper != '0) begin
      return upper & (~upper + TRACKERS'(1'b1));
    end
    return candidates & (~candidates + TRACKERS'(1'b1));
  endfunction

  // The pick of every destination is made a cycle ahead and registered, so
  // the router's late grant only selects a ready one-hot vector. A tracker
  // just issued is left out of the next pick, and a new message waits one
  // more cycle to be offered.
  typedef struct packed {
    logic [TrackerBits-1:0] index;
    slice_rsp_t             message;
  } rsp_offer_t;

  logic [AgentSlots-1:0][TRACKERS-1:0] rsp_pick_q;
  rsp_offer_t [AgentSlots-1:0] rsp_offer_q;
  rsp_offer_t rsp_offer;
  logic [NumAgents-1:0][TrackerBits-1:0] rsp_pointer_q;
  logic [TRACKERS-1:0] rsp_pick;
  logic [TrackerBits-1:0] rsp_pick_index;
  logic rsp_grant_ok;
  logic rsp_valid_q;
  slice_rsp_t rsp_q;

  logic [NumAgents-1:0] rsp_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_pick_q    <= '0;
      rsp_offer_q   <= '0;
      rsp_pending_q <= '0;
    end else begin
      for (int unsigned a = 0; a < NumAgents; a++) begin
        logic [TRACKERS-1:0] waiting;
        logic [TRACKERS-1:0] next;
        rsp_offer_t offer;
        for (int unsigned t = 0; t < TRACKERS; t++) begin
          waiting[t] = rsp_request[t] && !rsp_issued[t] && (rsp_data[t].agent == agent_id_t'(a));
        end
        next  = pick_from(waiting, rsp_pointer_q[a]);
        offer = '0;
        for (int unsigned t = 0; t < TRACKERS; t++) begin
          if (next[t]) begin
            offer.index |= TrackerBits'(t);
            offer.message = offer.message | rsp_data[t];
          end
        end
        rsp_pick_q[a]    <= next;
        rsp_offer_q[a]   <= offer;
        rsp_pending_q[a] <= |waiting;
      end
    end
  end

  // The pending bits leave straight from flops, because the router times
  // them against a short share of the cycle
  assign rsp_pending_o = rsp_pending_q;

  assign rsp_grant_ok = rsp_grant_i.valid && (32'(rsp_grant_i.agent) < NumAgents);
  assign rsp_pick = rsp_grant_ok ? rsp_pick_q[rsp_grant_i.agent] : '0;
  assign rsp_issued = rsp_pick;
  assign rsp_offer = rsp_offer_q[rsp_grant_i.agent];
  assign rsp_pick_index = rsp_offer.index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q   <= 1'b0;
      rsp_pointer_q <= '0;
    end else begin
      rsp_valid_q <= |rsp_pick;
      for (int unsigned a = 0; a < NumAgents; a++) begin
        if (|rsp_pick && rsp_grant_i.agent == agent_id_t'(a)) begin
          rsp_pointer_q[a] <= (32'(rsp_pick_index) == TRACKERS - 1) ? '0 : rsp_pick_index + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (|rsp_pick) begin
      rsp_q <= rsp_offer.message;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // ---------------------------------------------------------------------
  // Error records
  // ---------------------------------------------------------------------

  // Unexpected answers are logged in the cycle they arrive. Tracker records
  // (timeouts and illegal requests) wait for a free cycle.
  error_event_t srsp_record;
  error_event_t wdat_record;
  error_event_t record_picked;
  logic [TRACKERS-1:0] record_grant;
  logic [TrackerBits-1:0] record_index;
  logic record_any;
  logic record_take;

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

  smn_rr_arb #(
      .N(TRACKERS)
  ) u_record_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (record_request),
      .advance_i    (record_take),
      .grant_o      (record_grant),
      .grant_index_o(record_index),
      .valid_o      (record_any)
  );

  assign record_issued = record_take ? record_grant : '0;
  assign record_picked = record_data_at[record_index];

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

  // Only clean operations ask for a notice
  logic unused_inputs;
  assign unused_inputs = ^{wb_done_i, queue_full, cfg_i};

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
  `SMN_ASSERT(SnoopDataNotWithWdat, !(wdat_mine && linebuf_write_valid_i[0]))
  `SMN_ASSERT(
      ArrayBeatHeld,
      linebuf_write_valid_i[1] && !linebuf_write_ready_o[1] |=> linebuf_write_valid_i[1] && $stable
      (linebuf_write_i[1]))
  `SMN_ASSERT(
      MemoryBeatHeld,
      linebuf_write_valid_i[2] && !linebuf_write_ready_o[2] |=> linebuf_write_valid_i[2] && $stable
      (linebuf_write_i[2]))
  `SMN_ASSERT(RspGrantPending, rsp_grant_i.valid |-> |rsp_pick)
  `SMN_ASSERT(WriteQueueNoOverflow, stage2_valid_q |-> !queue_full || queue_pop)
  `SMN_ASSERT(WakeKnown, !$isunknown(wake_i))
  `SMN_ASSERT_KNOWN(AllocValidKnown, alloc_valid_i)
  `SMN_ASSERT_KNOWN(ResultValidKnown, result_i.valid)
  `SMN_ASSERT_VALID_KNOWN(AllocKnown, alloc_valid_i, alloc_i)
  `SMN_ASSERT_VALID_KNOWN(ResultKnown, result_i.valid, result_i.kind)
  `SMN_ASSERT_VALID_KNOWN(WriteOutKnown, data_write_valid_o, data_write_o.tracker)
  `SMN_ASSERT_VALID_KNOWN(RspOutKnown, rsp_valid_o, rsp_o)
  `SMN_ASSERT(WriteHeld, data_write_valid_o && !data_write_ready_i |=> data_write_valid_o && $stable
                         (data_write_o))
  `SMN_ASSERT(ReleaseOnePerTracker, $onehot0(release_issued))
  `SMN_ASSERT(RecordOnePerCycle, $onehot0(record_issued))
  `SMN_ASSERT(RetireOnePerTracker, $onehot0(retire_issued))
  `SMN_ASSERT(WbDoneHasTracker,
              wb_done_valid_i && wb_done_i.notify |-> 32'(wb_done_i.tracker) < TRACKERS)

endmodule
