// Shared ports of the trackers of one slice
//
// Every tracker asks for passes, lock releases, snoops, memory reads, array
// reads, writeback commits, retirements and writeback entries on ports of
// its own. Each resource picks round robin among the trackers that ask, in
// two levels (smn_tracker_port).

`include "smn_assert.svh"

module smn_tracker_ports
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned TRACKERS = 48
) (
    input logic clk_i,
    input logic rst_ni,

    // Passes, completion passes first
    input  logic  [TRACKERS-1:0] pass_request_i,
    input  logic  [TRACKERS-1:0] pass_complete_i,
    input  pass_t [TRACKERS-1:0] pass_i,
    output logic  [TRACKERS-1:0] pass_issued_o,
    output logic                 pass_request_valid_o,
    output pass_t                pass_request_o,
    input  logic                 pass_request_ready_i,

    // Lock releases
    input  logic          [TRACKERS-1:0] release_request_i,
    input  lock_release_t [TRACKERS-1:0] release_i,
    output logic          [TRACKERS-1:0] release_issued_o,
    output logic          [TRACKERS-1:0] release_pending_o,
    output logic          [TRACKERS-1:0] release_queued_o,
    output logic                         release_valid_o,
    output lock_release_t                release_o,

    // Snoops
    input  logic           [TRACKERS-1:0] snoop_request_i,
    input  snoop_request_t [TRACKERS-1:0] snoop_i,
    output logic           [TRACKERS-1:0] snoop_issued_o,
    output logic                          snoop_request_valid_o,
    output snoop_request_t                snoop_request_o,
    input  logic                          snoop_request_ready_i,

    // Memory reads
    input  logic      [TRACKERS-1:0] mem_request_i,
    input  mem_read_t [TRACKERS-1:0] mem_i,
    output logic      [TRACKERS-1:0] mem_issued_o,
    output logic                     mem_read_valid_o,
    output mem_read_t                mem_read_o,
    input  logic                     mem_read_ready_i,

    // Array reads
    input  logic       [TRACKERS-1:0] read_request_i,
    input  data_read_t [TRACKERS-1:0] read_i,
    output logic       [TRACKERS-1:0] read_issued_o,
    output logic                      data_read_valid_o,
    output data_read_t                data_read_o,
    input  logic                      data_read_ready_i,

    // Writeback commits
    input  logic   [TRACKERS-1:0] commit_request_i,
    input  wb_id_t [TRACKERS-1:0] commit_id_i,
    input  logic   [TRACKERS-1:0] commit_drop_i,
    output logic   [TRACKERS-1:0] commit_issued_o,
    output logic                  wb_commit_valid_o,
    output wb_id_t                wb_commit_id_o,
    output logic                  wb_commit_drop_o,

    // Retirements
    input  logic        [TRACKERS-1:0] retire_request_i,
    input  logic        [TRACKERS-1:0] retire_maint_i,
    input  logic        [TRACKERS-1:0] retire_error_i,
    input  agent_id_t   [TRACKERS-1:0] agent_i,
    output logic        [TRACKERS-1:0] retire_issued_o,
    output logic        [TRACKERS-1:0] retire_pending_o,
    output logic                       retire_valid_o,
    output agent_id_t                  retire_agent_o,
    output tracker_id_t                retire_tracker_o,
    output maint_done_t                maint_done_o,
    input  logic        [TRACKERS-1:0] record_queued_i,

    // Writeback entries for clean operations
    input  logic        [TRACKERS-1:0] wb_request_i,
    input  wb_request_t [TRACKERS-1:0] wb_i,
    output logic        [TRACKERS-1:0] wb_issued_o,
    output logic                       wb_request_valid_o,
    output wb_request_t                wb_request_o,
    input  logic                       wb_request_ready_i
);

  logic [TRACKERS-1:0] unused_pass_pending;
  logic [TRACKERS-1:0] unused_snoop_pending;
  logic [TRACKERS-1:0] unused_mem_pending;
  logic [TRACKERS-1:0] unused_read_pending;
  logic [TRACKERS-1:0] unused_wb_pending;
  logic [TRACKERS-1:0] commit_pending;

  // Completion passes go ahead of retries
  smn_tracker_port #(
      .T     (pass_t),
      .N     (TRACKERS),
      .URGENT(1'b1)
  ) u_pass_port (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(pass_request_i),
      .urgent_i (pass_complete_i),
      .block_i  ('0),
      .data_i   (pass_i),
      .issued_o (pass_issued_o),
      .pending_o(unused_pass_pending),
      .queued_o (),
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
      .request_i(release_request_i & ~commit_pending),
      .urgent_i ('0),
      .block_i  ('0),
      .data_i   (release_i),
      .issued_o (release_issued_o),
      .pending_o(release_pending_o),
      .queued_o (release_queued_o),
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
      .request_i(snoop_request_i),
      .urgent_i ('0),
      .block_i  ('0),
      .data_i   (snoop_i),
      .issued_o (snoop_issued_o),
      .pending_o(unused_snoop_pending),
      .queued_o (),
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
      .request_i(mem_request_i),
      .urgent_i ('0),
      .block_i  ('0),
      .data_i   (mem_i),
      .issued_o (mem_issued_o),
      .pending_o(unused_mem_pending),
      .queued_o (),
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
      .request_i(read_request_i),
      .urgent_i ('0),
      .block_i  ('0),
      .data_i   (read_i),
      .issued_o (read_issued_o),
      .pending_o(unused_read_pending),
      .queued_o (),
      .valid_o  (data_read_valid_o),
      .data_o   (data_read_o),
      .ready_i  (data_read_ready_i)
  );

  logic [TRACKERS-1:0][WbIdW:0] commit_data;
  logic [WbIdW:0] commit_out;

  for (genvar t = 0; t < TRACKERS; t++) begin : g_commit
    assign commit_data[t] = {commit_drop_i[t], commit_id_i[t]};
  end

  smn_tracker_port #(
      .T(logic [WbIdW:0]),
      .N(TRACKERS)
  ) u_commit_port (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(commit_request_i),
      .urgent_i ('0),
      .block_i  ('0),
      .data_i   (commit_data),
      .issued_o (commit_issued_o),
      .pending_o(commit_pending),
      .queued_o (),
      .valid_o  (wb_commit_valid_o),
      .data_o   (commit_out),
      .ready_i  (1'b1)
  );

  assign {wb_commit_drop_o, wb_commit_id_o} = commit_out;

  // A tracker retires toward its agent's allowance once its final RSP has
  // left, which may be after its locks are released. Its retirement must
  // not overtake its release or its error record, either of which can still
  // wait in a slot, because the tracker is offered again once it retires. A
  // maintenance tracker reports the end of its step to the flush engine
  // instead.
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
            maint: retire_maint_i[t],
            error: retire_error_i[t],
            agent: agent_i[t],
            tracker: tracker_id_t'(unsigned'(t))
        };
  end

  // The retirement leaves the slice as maint_done_o, so it leaves from a flop.
  // The port's message is zero while it has none, so the maint bit serves as
  // the valid of maint_done_o with no gate after the flop.
  smn_tracker_port #(
      .T         (retire_t),
      .N         (TRACKERS),
      .REGISTERED(1'b1)
  ) u_retire_port (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(retire_request_i),
      .urgent_i ('0),
      .block_i  (release_pending_o | record_queued_i),
      .data_i   (retire_data),
      .issued_o (retire_issued_o),
      .pending_o(retire_pending_o),
      .queued_o (),
      .valid_o  (retire_any),
      .data_o   (retire_out),
      .ready_i  (1'b1)
  );

  assign retire_valid_o = retire_any && !retire_out.maint;
  assign retire_agent_o = retire_out.agent;
  assign retire_tracker_o = retire_out.tracker;
  assign maint_done_o = '{valid: retire_out.maint, err: retire_out.error};

  smn_tracker_port #(
      .T(wb_request_t),
      .N(TRACKERS)
  ) u_wb_port (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(wb_request_i),
      .urgent_i ('0),
      .block_i  ('0),
      .data_i   (wb_i),
      .issued_o (wb_issued_o),
      .pending_o(unused_wb_pending),
      .queued_o (),
      .valid_o  (wb_request_valid_o),
      .data_o   (wb_request_o),
      .ready_i  (wb_request_ready_i)
  );

  `SMN_ASSERT(PassIssuedAsked, (pass_issued_o & ~pass_request_i) == '0)
  `SMN_ASSERT(ReleaseAfterCommit, (release_issued_o & commit_pending) == '0)
  `SMN_ASSERT(RetireAfterRelease, retire_any |-> !release_pending_o[retire_out.tracker])
  `SMN_ASSERT(RetireAfterRecord, retire_any |-> !record_queued_i[retire_out.tracker])
  `SMN_ASSERT(RetireEmptyIsZero, !retire_any |-> retire_out == '0)

endmodule
