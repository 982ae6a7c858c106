// Proof harness of smn_tracker_entry: one tracker whose neighbours answer within small limits

module smn_tracker_entry_formal
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned TIMEOUT = 4,
    parameter int unsigned PORT_WAIT = 1,
    parameter int unsigned PASS_WAIT = 3,
    parameter int unsigned RESULT_WAIT = 6,
    parameter int unsigned ANSWER_WAIT = 3
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           alloc_i,
    input tracker_alloc_t alloc_data_i,
    input logic           result_i,
    input lookup_result_t result_data_i,
    input logic           tag_error_i,
    input logic           pass_issued_i,
    input logic           release_issued_i,
    input logic           retire_issued_i,
    input logic           snoop_issued_i,
    input logic           snoop_done_i,
    input snoop_done_t    snoop_done_data_i,
    input logic           stash_accept_i,
    input logic           stash_finished_i,
    input logic           stash_timed_out_i,
    input logic           stash_owed_i,
    input logic           mem_issued_i,
    input logic           mem_done_i,
    input logic           mem_error_i,
    input logic           read_issued_i,
    input logic           read_accepted_i,
    input logic           write_issued_i,
    input logic           write_done_i,
    input logic           data_queued_i,
    input rdat_header_t   data_queued_data_i,
    input logic           linebuf_write_i,
    input logic           linebuf_beat_i,
    input logic           linebuf_error_i,
    input logic           operand_write_i,
    input logic           ack_i,
    input taken_t         rsp_taken_i,
    input rdat_taken_t    rdat_taken_i,
    input logic           wdat_late_i,
    input logic           wdat_late_beat_i,
    input logic           ack_late_i,
    input logic           snoop_owed_i,
    input logic           wb_request_issued_i,
    input logic           wb_granted_i,
    input wb_id_t         wb_granted_id_i,
    input logic           wb_done_i,
    input logic           wb_error_i,
    input logic           rsp_issued_i,
    input logic           commit_issued_i,
    input logic           record_issued_i
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  logic [15:0] timeout;

  assign timeout = 16'(TIMEOUT);

  // Tracker outputs
  logic                 free;
  agent_id_t            agent;
  logic                 pass_request;
  logic                 pass_complete;
  pass_t                pass;
  logic                 release_request;
  lock_release_t        release_info;
  logic                 retire_request;
  logic                 retire_maint;
  logic                 retire_error;
  logic                 snoop_request;
  snoop_request_t       snoop;
  logic                 offer_valid;
  stash_offer_t         offer;
  logic                 stash_expired;
  logic                 mem_request;
  mem_read_t            mem;
  logic                 read_request;
  data_read_t           read;
  logic                 write_request;
  data_write_t          write;
  logic           [1:0] wdat_open;
  logic                 wdat_operand;
  logic                 ack_open;
  logic                 take_wait;
  agent_id_t            ack_agent;
  logic           [1:0] wdat_owed;
  logic                 ack_owed;
  logic                 wb_request;
  wb_request_t          wb;
  logic                 rsp_request;
  slice_rsp_t           rsp;
  logic                 commit_request;
  wb_id_t               commit_id;
  logic                 commit_drop;
  logic                 record_request;
  error_event_t         record;

  smn_tracker_entry #(
      .SLICE_INDEX (0),
      .INDEX       (0),
      .TRACKERS    (2),
      .READ_CYCLES (ANSWER_WAIT),
      .WRITE_CYCLES(ANSWER_WAIT),
      .ARRAY_WAIT  (ANSWER_WAIT)
  ) u_entry (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .timeout_i          (timeout),
      .alloc_i            (alloc_i),
      .alloc_data_i       (alloc_data_i),
      .result_i           (result_i),
      .result_data_i      (result_data_i),
      .wake_i             (1'b0),
      .free_o             (free),
      .agent_o            (agent),
      .pass_request_o     (pass_request),
      .pass_complete_o    (pass_complete),
      .pass_o             (pass),
      .pass_issued_i      (pass_issued_i),
      .release_request_o  (release_request),
      .release_o          (release_info),
      .release_issued_i   (release_issued_i),
      .retire_request_o   (retire_request),
      .retire_maint_o     (retire_maint),
      .retire_error_o     (retire_error),
      .retire_issued_i    (retire_issued_i),
      .snoop_request_o    (snoop_request),
      .snoop_o            (snoop),
      .snoop_issued_i     (snoop_issued_i),
      .snoop_done_i       (snoop_done_i),
      .snoop_done_data_i  (snoop_done_data_i),
      .offer_valid_o      (offer_valid),
      .offer_o            (offer),
      .stash_accept_i     (stash_accept_i),
      .stash_finished_i   (stash_finished_i),
      .stash_timed_out_i  (stash_timed_out_i),
      .stash_owed_i       (stash_owed_i),
      .stash_taken_i      (1'b0),
      .stash_waiting_i    (1'b0),
      .stash_expired_o    (stash_expired),
      .mem_request_o      (mem_request),
      .mem_o              (mem),
      .mem_issued_i       (mem_issued_i),
      .mem_done_i         (mem_done_i),
      .mem_error_i        (mem_error_i),
      .read_request_o     (read_request),
      .read_o             (read),
      .read_issued_i      (read_issued_i),
      .read_accepted_i    (read_accepted_i),
      .write_request_o    (write_request),
      .write_o            (write),
      .write_issued_i     (write_issued_i),
      .write_done_i       (write_done_i),
      .data_queued_i      (data_queued_i),
      .data_queued_data_i (data_queued_data_i),
      .linebuf_write_i    (linebuf_write_i),
      .linebuf_beat_i     (linebuf_beat_i),
      .linebuf_error_i    (linebuf_error_i),
      .wdat_open_o        (wdat_open),
      .wdat_operand_o     (wdat_operand),
      .operand_write_i    (operand_write_i),
      .ack_open_o         (ack_open),
      .ack_agent_o        (ack_agent),
      .ack_i              (ack_i),
      .rsp_taken_i        (rsp_taken_i),
      .rdat_taken_i       (rdat_taken_i),
      .take_wait_o        (take_wait),
      .held_i             (1'b0),
      .slice_held_i       (1'b0),
      .wdat_owed_o        (wdat_owed),
      .ack_owed_o         (ack_owed),
      .wdat_late_i        (wdat_late_i),
      .wdat_late_beat_i   (wdat_late_beat_i),
      .ack_late_i         (ack_late_i),
      .snoop_owed_i       (snoop_owed_i),
      .wb_request_o       (wb_request),
      .wb_o               (wb),
      .wb_request_issued_i(wb_request_issued_i),
      .wb_granted_i       (wb_granted_i),
      .wb_granted_id_i    (wb_granted_id_i),
      .wb_done_i          (wb_done_i),
      .wb_error_i         (wb_error_i),
      .rsp_request_o      (rsp_request),
      .rsp_o              (rsp),
      .rsp_issued_i       (rsp_issued_i),
      .commit_request_o   (commit_request),
      .commit_id_o        (commit_id),
      .commit_drop_o      (commit_drop),
      .commit_issued_i    (commit_issued_i),
      .record_request_o   (record_request),
      .record_o           (record),
      .record_issued_i    (record_issued_i)
  );

  smn_tracker_entry_check #(
      .TRACKERS    (2),
      .READ_CYCLES (ANSWER_WAIT),
      .WRITE_CYCLES(ANSWER_WAIT),
      .ARRAY_WAIT  (ANSWER_WAIT)
  ) u_check (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .timeout_i        (timeout),
      .alloc_i          (alloc_i),
      .free_o           (free),
      .release_request_o(release_request),
      .release_issued_i (release_issued_i),
      .rsp_request_o    (rsp_request),
      .rsp_o            (rsp),
      .data_queued_i    (data_queued_i),
      .rsp_taken_i      (rsp_taken_i),
      .rdat_taken_i     (rdat_taken_i)
  );

  // Shared ports: a request is taken within PORT_WAIT cycles, a pass within PASS_WAIT
  localparam int unsigned Ports = 11;

  logic [Ports-1:0] port_request;
  logic [Ports-1:0] port_issued;
  logic [Ports-1:0] port_limit;
  logic [      3:0] port_wait_q  [Ports];

  assign port_request = {
    pass_request,
    release_request,
    retire_request,
    snoop_request,
    mem_request,
    read_request,
    write_request,
    wb_request,
    rsp_request,
    commit_request,
    record_request
  };
  assign port_issued = {
    pass_issued_i,
    release_issued_i,
    retire_issued_i,
    snoop_issued_i,
    mem_issued_i,
    read_issued_i,
    write_issued_i,
    wb_request_issued_i,
    rsp_issued_i,
    commit_issued_i,
    record_issued_i
  };

  always_comb begin
    port_limit = '0;
    for (int p = 0; p < Ports; p++) begin
      port_limit[p] = (32'(port_wait_q[p]) >= ((p == Ports - 1) ? PASS_WAIT : PORT_WAIT));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < Ports; p++) port_wait_q[p] <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        port_wait_q[p] <= (port_request[p] && !port_issued[p]) ? port_wait_q[p] + 4'd1 : '0;
      end
    end
  end

  always_comb begin
    assume ((port_issued & ~port_request) == '0);
    assume ((port_request & port_limit & ~port_issued) == '0);
  end

  // Answers after an issue: lookup or completion result, snoop, memory read,
  // array read and write, and writeback grant. The first lookup goes to the
  // pipe with the allocation.
  localparam int unsigned Answers = 6;

  logic [Answers-1:0] answer_start;
  logic [Answers-1:0] answer_end;
  logic [Answers-1:0] pending_q;
  logic [        3:0] age_q        [Answers];

  assign answer_start = {
    alloc_i || pass_issued_i,
    snoop_issued_i,
    mem_issued_i,
    read_issued_i,
    write_issued_i,
    wb_request_issued_i
  };
  assign answer_end = {
    result_i, snoop_done_i, mem_done_i, read_accepted_i, write_done_i, wb_granted_i
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      for (int a = 0; a < Answers; a++) age_q[a] <= '0;
    end else begin
      for (int a = 0; a < Answers; a++) begin
        if (answer_start[a]) begin
          pending_q[a] <= 1'b1;
          age_q[a] <= 4'd1;
        end else if (answer_end[a]) begin
          pending_q[a] <= 1'b0;
          age_q[a] <= '0;
        end else if (pending_q[a]) begin
          age_q[a] <= age_q[a] + 4'd1;
        end
      end
    end
  end

  always_comb begin
    assume ((answer_end & ~pending_q) == '0);
    for (int a = 0; a < Answers; a++) begin
      if (pending_q[a] && 32'(age_q[a]) >= ((a == Answers - 1) ? RESULT_WAIT : ANSWER_WAIT)) begin
        assume (answer_end[a]);
      end
    end
  end

  // Lookup and completion results match their pass. A lookup is done or in
  // error, because this harness has no other tracker to park behind, and a
  // completion is never replayed.
  logic complete_pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_pass_q <= 1'b0;
    end else if (alloc_i) begin
      complete_pass_q <= 1'b0;
    end else if (pass_issued_i) begin
      complete_pass_q <= pass_complete;
    end
  end

  // The lookup's action comes from the directory decision of the tag pipe,
  // on the entry the result reports
  dir_action_t action;

  smn_dir_decide u_decide (
      .opcode_i           (pass.opcode),
      .agent_i            (pass.agent),
      .cls_i              (pass.cls),
      .hit_i              (result_data_i.hit),
      .entry_i            (result_data_i.old_entry),
      .set_has_tag_error_i(tag_error_i),
      .illegal_i          (pass.illegal),
      .action_o           (action)
  );

  always_comb begin
    if (result_i) begin
      assume ((result_data_i.kind == PassComplete) == complete_pass_q);
      if (complete_pass_q) begin
        assume (result_data_i.outcome == OutcomeDone);
      end else begin
        assume (result_data_i.outcome inside {OutcomeDone, OutcomeError});
        assume (result_data_i.action == action);
      end
    end
  end

  // Requests only, maintenance steps are left out
  always_comb begin
    assume (!alloc_i || free);
    assume (!alloc_i || !alloc_data_i.maint);
  end

  // Memory data: both beats reach the line buffer before a read without error ends
  logic [1:0] beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_q <= '0;
    end else if (alloc_i) begin
      beats_q <= '0;
    end else if (linebuf_write_i) begin
      beats_q[linebuf_beat_i] <= 1'b1;
    end
  end

  always_comb begin
    if (mem_done_i && !mem_error_i) assume (beats_q == 2'b11);
    if (linebuf_write_i) assume (!free && !retire_request);
  end

  // Array data for the line buffer, and dirty snoop data, arrive in full
  logic       fill_owed_q;
  logic [1:0] fill_beats_q;
  logic [3:0] fill_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_owed_q  <= 1'b0;
      fill_beats_q <= '0;
      fill_age_q   <= '0;
    end else if (read_issued_i && read.dest == DestLineBuffer) begin
      fill_owed_q  <= 1'b1;
      fill_beats_q <= '0;
      fill_age_q   <= 4'd1;
    end else if (fill_owed_q) begin
      if (linebuf_write_i) fill_beats_q[linebuf_beat_i] <= 1'b1;
      if ((fill_beats_q | (linebuf_write_i ? 2'(1) << linebuf_beat_i : 2'b00)) == 2'b11) begin
        fill_owed_q <= 1'b0;
      end
      fill_age_q <= fill_age_q + 4'd1;
    end
  end

  always_comb begin
    if (fill_owed_q && 32'(fill_age_q) >= ANSWER_WAIT) begin
      assume (linebuf_write_i && (fill_beats_q | (2'(1) << linebuf_beat_i)) == 2'b11);
    end
    if (snoop_done_i && snoop_done_data_i.dirty && snoop.sink == SinkLineBuffer) begin
      assume (beats_q == 2'b11);
    end
  end

  // Clean write: the entry's B comes within ANSWER_WAIT cycles of its commit
  logic       wb_taken_q;
  logic       wb_pending_q;
  logic [3:0] wb_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_taken_q   <= 1'b0;
      wb_pending_q <= 1'b0;
      wb_age_q     <= '0;
    end else if (alloc_i) begin
      wb_taken_q   <= 1'b0;
      wb_pending_q <= 1'b0;
      wb_age_q     <= '0;
    end else begin
      if (wb_granted_i) wb_taken_q <= 1'b1;
      if (commit_issued_i && wb_taken_q) begin
        wb_pending_q <= 1'b1;
        wb_age_q     <= 4'd1;
      end else if (wb_done_i) begin
        wb_pending_q <= 1'b0;
      end else if (wb_pending_q) begin
        wb_age_q <= wb_age_q + 4'd1;
      end
    end
  end

  always_comb begin
    if (wb_done_i) assume (wb_pending_q);
    if (wb_pending_q && 32'(wb_age_q) >= ANSWER_WAIT) assume (wb_done_i);
  end

  // Data for the requester enters the response queue within ANSWER_WAIT
  // cycles of its lookup, array read or write
  logic       data_owed_q;
  logic [3:0] data_age_q;
  logic       data_start;

  assign data_start = (result_i && !complete_pass_q && result_data_i.hit
      && result_data_i.action.read_array && result_data_i.outcome == OutcomeDone
      && !result_data_i.action.error)
      || (read_issued_i && read.dest == DestResponse)
      || (write_issued_i && write.respond);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_owed_q <= 1'b0;
      data_age_q  <= '0;
    end else if (data_start) begin
      data_owed_q <= 1'b1;
      data_age_q  <= 4'd1;
    end else if (data_queued_i) begin
      data_owed_q <= 1'b0;
    end else if (data_owed_q) begin
      data_age_q <= data_age_q + 4'd1;
    end
  end

  always_comb begin
    if (data_queued_i) begin
      assume (data_owed_q);
      assume (data_queued_data_i.agent == agent);
      assume (data_queued_data_i.txn_id == rsp.rsp.txn_id);
    end
    if (data_owed_q && 32'(data_age_q) >= ANSWER_WAIT) assume (data_queued_i);
  end

  // Stash unit: the offer finishes within ANSWER_WAIT cycles
  logic       offered_q;
  logic [3:0] offer_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q   <= 1'b0;
      offer_age_q <= '0;
    end else if (alloc_i) begin
      offered_q   <= 1'b0;
      offer_age_q <= '0;
    end else if (offer_valid && !stash_finished_i) begin
      offered_q   <= 1'b1;
      offer_age_q <= offer_age_q + 4'd1;
    end
  end

  always_comb begin
    if (stash_accept_i) assume (offer_valid);
    if (stash_finished_i || stash_timed_out_i) assume (offered_q || offer_valid);
    if (offer_valid && 32'(offer_age_q) >= ANSWER_WAIT) assume (stash_finished_i);
  end

  // The agent takes a DBIDResp, a Comp in E and every line of ours within
  // ANSWER_WAIT cycles of its issue or queuing, and no other take names this
  // tracker under our transaction ID
  logic       rsp_out_q;
  logic       data_out_q;
  logic [3:0] rsp_out_age_q;
  logic [3:0] data_out_age_q;
  logic       rsp_take;
  logic       data_take;

  assign rsp_take = rsp_taken_i.valid && rsp_taken_i.tracker == '0;
  assign data_take = rdat_taken_i.valid && !rdat_taken_i.stash && rdat_taken_i.tracker == '0 &&
      rdat_taken_i.txn_id == rsp.rsp.txn_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_out_q      <= 1'b0;
      data_out_q     <= 1'b0;
      rsp_out_age_q  <= '0;
      data_out_age_q <= '0;
    end else if (alloc_i) begin
      rsp_out_q      <= 1'b0;
      data_out_q     <= 1'b0;
      rsp_out_age_q  <= '0;
      data_out_age_q <= '0;
    end else begin
      if (rsp_issued_i && (rsp.rsp.kind == RspDbidResp || rsp.rsp.state == PrivE)) begin
        rsp_out_q     <= 1'b1;
        rsp_out_age_q <= 4'd1;
      end else if (rsp_take) begin
        rsp_out_q <= 1'b0;
      end else if (rsp_out_q) begin
        rsp_out_age_q <= rsp_out_age_q + 4'd1;
      end
      if (data_queued_i) begin
        data_out_q     <= 1'b1;
        data_out_age_q <= 4'd1;
      end else if (data_take) begin
        data_out_q <= 1'b0;
      end else if (data_out_q) begin
        data_out_age_q <= data_out_age_q + 4'd1;
      end
    end
  end

  always_comb begin
    if (rsp_take) assume (rsp_out_q);
    if (data_take) assume (data_out_q);
    if (rsp_out_q && 32'(rsp_out_age_q) >= ANSWER_WAIT) assume (rsp_take);
    if (data_out_q && 32'(data_out_age_q) >= ANSWER_WAIT) assume (data_take);
  end

  // Agents send write data, operands and CompAck only while they are awaited,
  // and late ones only while owed
  always_comb begin
    if (ack_i) assume (ack_open);
    if (operand_write_i) assume (wdat_open[0] && wdat_operand);
    if (wdat_late_i) assume (wdat_owed[wdat_late_beat_i]);
    if (ack_late_i) assume (ack_owed);
  end

  logic unused_outputs;
  assign unused_outputs = ^{pass, release_info, retire_maint, retire_error, snoop, offer,
                            stash_expired, mem, ack_agent, wb, commit_id, commit_drop, record,
                            wb_granted_id_i, snoop_done_data_i, wb_error_i, linebuf_error_i,
                            snoop_owed_i, stash_owed_i, take_wait};

endmodule
