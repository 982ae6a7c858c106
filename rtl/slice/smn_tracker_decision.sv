// Request and lookup decision of one tracker
//
// The request is taken at allocation and checked for the faults that the
// pass does not carry (a wrong core ID, a bad atomic). When the lookup pass
// comes back done or in error, its decision is kept for the rest of the flow.
// A maintenance step has no requester, so we decide its snoops here from the
// entry the pass found.

`include "smn_assert.svh"

module smn_tracker_decision
  import smn_pkg::*;
  import smn_slice_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic           alloc_i,
    input tracker_alloc_t alloc_data_i,
    input logic           in_lookup_i,
    input logic           lookup_result_i,
    input lookup_result_t result_data_i,

    output tracker_request_t  request_o,
    output tracker_decision_t decision_o,

    // Decision taken in this cycle, and what the flow starts from
    output logic       take_decision_o,
    output logic       result_error_o,
    output logic       refused_o,
    output dir_entry_t maint_entry_o
);

  tracker_request_t  request_q;
  tracker_decision_t decision_q;

  assign request_o = request_q;
  assign decision_o = decision_q;

  assign take_decision_o = in_lookup_i && lookup_result_i
      && (result_data_i.outcome inside {OutcomeDone, OutcomeError});
  assign result_error_o = (result_data_i.outcome == OutcomeError) || result_data_i.action.error;

  // A maintenance step is a CleanShared or CleanInvalid of the line it finds
  dir_entry_t maint_entry;
  logic       maint_flush;
  logic       scrub_step;
  logic       maint_shared;
  logic       maint_hit;
  logic       maint_snoop;
  core_vec_t  maint_mask;

  assign maint_entry = result_data_i.old_entry;
  assign maint_flush = request_q.maint && (request_q.maint_req.kind == MaintFlushWay);
  assign scrub_step = request_q.maint && (request_q.maint_req.kind == MaintScrub);
  assign maint_shared = (request_q.maint_req.kind == MaintCleanShared);
  assign maint_hit = !scrub_step && (maint_flush ? (maint_entry.state != LlcInvalid)
      : result_data_i.hit);
  assign maint_snoop = maint_shared ? maint_entry.owner_valid : (maint_entry.core_valid != '0);
  assign maint_mask = maint_shared ? (core_vec_t'(1) << maint_entry.owner) : maint_entry.core_valid;
  assign maint_entry_o = maint_entry;

  // Illegal requests are answered with ErrProtocol and logged
  assign refused_o = !request_q.maint && result_data_i.action.error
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
      request_q <= '0;
    end else begin
      if (alloc_i) begin
        request_q.maint <= alloc_data_i.maint;
        request_q.maint_req <= alloc_data_i.maint_req;
        request_q.illegal <= !alloc_data_i.maint && (wrong_core || bad_atomic);
        request_q.opcode <= alloc_req.opcode;
        request_q.line_addr <= alloc_req.addr[AddrW-1:LineOffsetW];
        if (alloc_data_i.maint) begin
          request_q.opcode <= (alloc_data_i.maint_req.kind == MaintCleanShared) ? OpCleanShared
              : OpCleanInvalid;
          request_q.line_addr <= alloc_data_i.maint_req.line_addr;
        end
        request_q.agent <= alloc_data_i.request.agent;
        request_q.cls <= alloc_req.cls;
        request_q.txn_id <= alloc_req.txn_id;
        request_q.atomic_op <= alloc_req.atomic_op;
        request_q.atomic_size <= alloc_req.atomic_size;
        request_q.offset <= alloc_req.addr[LineOffsetW-1:0];
        request_q.target <= alloc_req.stash_target;
      end
      if (lookup_result_i) begin
        request_q.set <= result_data_i.set;
        request_q.way <= result_data_i.way;
      end
      // A flush of one way learns its line from the tag it finds there
      if (take_decision_o && maint_flush) begin
        request_q.line_addr <= result_data_i.victim_line;
      end
    end
  end

  // Decision, loaded when the lookup pass is done
  tracker_decision_t decision;

  always_comb begin
    decision = '0;
    decision.keep_way = (result_data_i.outcome == OutcomeDone)
        && (result_data_i.hit || result_data_i.action.allocate);
    decision.snoop_kind = result_data_i.action.snoop_kind;
    decision.send_comp = 1'b1;
    decision.err = result_data_i.action.error ? result_data_i.action.err : ErrTag;
    decision.victim_line = result_data_i.victim_line;
    decision.victim_holders = result_data_i.victim_entry.core_valid;
    decision.victim_dirty = (result_data_i.victim_entry.state == LlcDirty);
    if (result_data_i.kind == PassMaint) begin
      decision.send_comp = 1'b0;
      decision.err = ErrNone;
      if (result_data_i.outcome == OutcomeDone && maint_hit) begin
        decision.hit = 1'b1;
        decision.clean = 1'b1;
        decision.hit_snoop = maint_snoop;
        decision.snoop_kind = maint_shared ? SnpShared : SnpInvalidate;
        decision.snoop_mask = maint_mask;
      end
    end else if (!result_error_o) begin
      decision.hit = result_data_i.hit;
      decision.miss = !result_data_i.hit && result_data_i.action.read_memory;
      decision.fill = result_data_i.action.allocate;
      decision.hit_snoop = result_data_i.hit && result_data_i.action.snoop;
      decision.snoop_mask = result_data_i.action.snoop_mask;
      decision.want_wdat = result_data_i.action.want_wdat;
      decision.send_comp = result_data_i.action.send_comp;
      decision.expect_ack = result_data_i.action.expect_ack;
      decision.stash = (request_q.opcode == OpWriteStash);
      decision.atomic = (request_q.opcode == OpAtomic);
      decision.clean = result_data_i.action.write_memory;
      decision.err = ErrNone;
      decision.grant = result_data_i.action.grant;
      decision.victim_valid = result_data_i.action.allocate && result_data_i.victim_valid;
      decision.victim_wb = result_data_i.action.allocate && result_data_i.victim_valid
          && result_data_i.victim_wb;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_q <= '0;
    end else if (take_decision_o) begin
      decision_q <= decision;
    end
  end

  // Fields of the allocation and the pass that other blocks read
  logic unused_inputs;
  assign unused_inputs = ^{alloc_data_i, result_data_i};

  `SMN_ASSERT(DecisionKnown, take_decision_o |-> !$isunknown(result_data_i.action))
  `SMN_ASSERT(MarkedPassRefused, take_decision_o && request_q.illegal |-> refused_o)
  `SMN_ASSERT(StashNeverAcked, !(decision_q.stash && decision_q.expect_ack))

endmodule
