// One bank of the data array: its single-port RAM, its request queues and its choice of operation

// A line operation holds the bank for two cycles, beat 0 in the issue cycle and beat 1 in the
// next. Hits from the tag pipe, reads from the trackers and line writes wait in three queues,
// and a hit that finds the bank idle and its queue empty goes straight to the RAM. A write does
// not pass a read that was queued ahead of it, and once eligible it waits for at most
// WRITE_WAIT_LIMIT reads. The controller owns the sinks, so the bank asks for one and issues only
// when it is granted.

`include "smn_assert.svh"

module smn_data_bank
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned SETS = 2048,
    parameter int unsigned HIT_DEPTH = 8,
    parameter int unsigned READ_DEPTH = 2,
    parameter int unsigned WRITE_DEPTH = 2,
    parameter int unsigned WRITE_WAIT_LIMIT = 2,
    parameter int unsigned BEAT_CODE_W = 288,
    localparam int unsigned HitCountW = $clog2(HIT_DEPTH + 1),
    localparam int unsigned WordW = 64,
    localparam int unsigned Words = BEAT_CODE_W / DataCodeW
) (
    input logic clk_i,
    input logic rst_ni,

    // Hits from the tag pipe
    input  logic                       hit_valid_i,
    input  data_read_t                 hit_i,
    output logic       [HitCountW-1:0] hit_free_o,

    // Reads from the trackers
    input  logic       read_push_i,
    input  data_read_t read_i,
    output logic       read_full_o,

    // Encoded line writes
    input  logic                                    write_push_i,
    input  data_read_t                              write_info_i,
    input  logic                                    write_array_i,
    input  logic                                    write_respond_i,
    input  logic                                    write_error_i,
    input  logic       [      1:0][BEAT_CODE_W-1:0] write_code_i,
    input  data_flip_t                              write_flip_i,
    input  logic       [WordW-1:0]                  write_old_value_i,
    output logic                                    write_full_o,
    output logic       [      1:0][BEAT_CODE_W-1:0] write_head_code_o,
    output logic                                    write_head_error_o,
    output logic       [WordW-1:0]                  write_head_old_value_o,

    // Sinks able to take a line now
    input logic response_ok_i,
    input logic line_ok_i,
    input logic scrub_ok_i,
    input logic writeback_ok_i,

    // Choice and issue
    output logic       [2:0] sink_request_o,
    input  logic             sink_grant_i,
    output logic             issue_o,
    output data_read_t       issue_op_o,
    output logic             issue_write_o,

    // Read data, two cycles after each beat's issue
    output logic [BEAT_CODE_W-1:0] rdata_o,

    // Completed writes
    output logic        done_valid_o,
    output tracker_id_t done_tracker_o,
    input  logic        done_clear_i
);

  localparam int unsigned SetW = $clog2(SETS);
  localparam int unsigned LineRowW = SetW + 2;
  localparam int unsigned Rows = SETS * Ways * BeatsPerLine / DataBanks;
  localparam int unsigned ReadCountW = $clog2(READ_DEPTH + 1);
  localparam int unsigned WritePtrW = (WRITE_DEPTH > 1) ? $clog2(WRITE_DEPTH) : 1;
  localparam int unsigned WriteCountW = $clog2(WRITE_DEPTH + 1);
  localparam int unsigned WaitW = $clog2(WRITE_WAIT_LIMIT + 1);

  localparam int unsigned ToResponse = 0;
  localparam int unsigned ToLine = 1;
  localparam int unsigned ToWriteback = 2;

  // Two ways of a set share a bank only when they differ in way[3:2], so a line's row is
  // {set, way[3:2]} and its beats sit next to each other
  function automatic logic [LineRowW-1:0] line_row(logic [SetW-1:0] set, logic [1:0] way_high);
    return {set, way_high};
  endfunction

  // Hit queue
  logic hit_push, hit_pop, hit_full, hit_empty;
  data_read_t hit_head;
  logic [HitCountW-1:0] hit_count;

  smn_fifo #(
      .T    (data_read_t),
      .DEPTH(HIT_DEPTH)
  ) u_hit_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (hit_push),
      .data_i (hit_i),
      .full_o (hit_full),
      .pop_i  (hit_pop),
      .data_o (hit_head),
      .empty_o(hit_empty),
      .count_o(hit_count)
  );

  assign hit_free_o = HitCountW'(HIT_DEPTH) - hit_count;

  // Tracker read queue
  logic read_pop, read_empty;
  data_read_t read_head;
  logic [ReadCountW-1:0] read_count;

  smn_fifo #(
      .T    (data_read_t),
      .DEPTH(READ_DEPTH)
  ) u_read_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (read_push_i),
      .data_i (read_i),
      .full_o (read_full_o),
      .pop_i  (read_pop),
      .data_o (read_head),
      .empty_o(read_empty),
      .count_o(read_count)
  );

  // Write queue; each entry counts the reads of both queues that are still ahead of it
  data_read_t [WRITE_DEPTH-1:0]                                  write_info_q;
  logic       [WRITE_DEPTH-1:0]                                  write_array_q;
  logic       [WRITE_DEPTH-1:0]                                  write_respond_q;
  logic       [WRITE_DEPTH-1:0]                                  write_error_q;
  logic       [WRITE_DEPTH-1:0][           1:0][BEAT_CODE_W-1:0] write_code_q;
  data_flip_t [WRITE_DEPTH-1:0]                                  write_flip_q;
  logic       [WRITE_DEPTH-1:0][     WordW-1:0]                  write_old_value_q;
  logic       [WRITE_DEPTH-1:0][ HitCountW-1:0]                  older_hits_q;
  logic       [WRITE_DEPTH-1:0][ReadCountW-1:0]                  older_reads_q;
  logic [WritePtrW-1:0] write_head_q, write_tail_q;
  logic [WriteCountW-1:0] write_count_q;
  logic                   write_pop;
  logic [  HitCountW-1:0] hits_next;
  logic [ ReadCountW-1:0] reads_next;

  function automatic logic [WritePtrW-1:0] step_ptr(logic [WritePtrW-1:0] ptr);
    return (ptr == WritePtrW'(WRITE_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign hits_next  = hit_count + HitCountW'(hit_push) - HitCountW'(hit_pop);
  assign reads_next = read_count + ReadCountW'(read_push_i) - ReadCountW'(read_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_head_q  <= '0;
      write_tail_q  <= '0;
      write_count_q <= '0;
      older_hits_q  <= '0;
      older_reads_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < WRITE_DEPTH; entry++) begin
        if (hit_pop && older_hits_q[entry] != '0) begin
          older_hits_q[entry] <= older_hits_q[entry] - 1'b1;
        end
        if (read_pop && older_reads_q[entry] != '0) begin
          older_reads_q[entry] <= older_reads_q[entry] - 1'b1;
        end
      end
      if (write_push_i) begin
        older_hits_q[write_tail_q] <= hits_next;
        older_reads_q[write_tail_q] <= reads_next;
        write_tail_q <= step_ptr(write_tail_q);
      end
      if (write_pop) begin
        write_head_q <= step_ptr(write_head_q);
      end
      write_count_q <= write_count_q + WriteCountW'(write_push_i) - WriteCountW'(write_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_push_i) begin
      write_info_q[write_tail_q] <= write_info_i;
      write_array_q[write_tail_q] <= write_array_i;
      write_respond_q[write_tail_q] <= write_respond_i;
      write_error_q[write_tail_q] <= write_error_i;
      write_code_q[write_tail_q] <= write_code_i;
      write_flip_q[write_tail_q] <= write_flip_i;
      write_old_value_q[write_tail_q] <= write_old_value_i;
    end
  end

  assign write_full_o = (write_count_q == WriteCountW'(WRITE_DEPTH));
  assign write_head_code_o = write_code_q[write_head_q];
  assign write_head_error_o = write_error_q[write_head_q];
  assign write_head_old_value_o = write_old_value_q[write_head_q];

  // Bank state
  logic                       busy_q;
  logic                       second_write_q;
  logic                       second_access_q;
  logic        [LineRowW-1:0] second_row_q;
  logic                       done_q;
  tracker_id_t                done_tracker_q;
  logic        [   WaitW-1:0] write_wait_q;
  logic                       read_turn_q;

  // Candidates
  data_read_t                 hit_op;
  logic hit_available, read_available, write_available;
  logic hit_ok, read_ok, write_ok, read_sink_ok;
  logic pick_hit, pick_read, pick_write;
  logic write_respond, write_array;

  assign hit_op = hit_empty ? hit_i : hit_head;
  assign hit_available = !hit_empty || hit_valid_i;
  assign read_available = !read_empty;
  assign write_respond = write_respond_q[write_head_q];
  assign write_array = write_array_q[write_head_q];
  assign write_available = (write_count_q != '0) && (older_hits_q[write_head_q] == '0) &&
      (older_reads_q[write_head_q] == '0) && !done_q;

  always_comb begin
    case (read_head.dest)
      DestResponse: read_sink_ok = response_ok_i;
      DestLineBuffer: read_sink_ok = line_ok_i;
      DestWriteback: read_sink_ok = writeback_ok_i;
      default: read_sink_ok = scrub_ok_i;
    endcase
  end

  assign hit_ok = !busy_q && hit_available && response_ok_i;
  assign read_ok = !busy_q && read_available && read_sink_ok;
  assign write_ok = !busy_q && write_available && (!write_respond || response_ok_i);

  // Reads alternate between the two read queues; a write goes when no read can or when it has
  // waited its limit
  assign pick_write = write_ok && ((write_wait_q == WaitW'(WRITE_WAIT_LIMIT)) || !(hit_ok || read_ok));
  assign pick_hit = !pick_write && hit_ok && (!read_ok || !read_turn_q);
  assign pick_read = !pick_write && !pick_hit && read_ok;

  always_comb begin
    sink_request_o = '0;
    sink_request_o[ToResponse] = pick_hit || (pick_write && write_respond) ||
        (pick_read && read_head.dest == DestResponse);
    sink_request_o[ToLine] = pick_read &&
        (read_head.dest == DestLineBuffer || read_head.dest == DestScrub);
    sink_request_o[ToWriteback] = pick_read && read_head.dest == DestWriteback;
  end

  assign issue_o = (pick_hit || pick_read || pick_write) && ((sink_request_o == '0) || sink_grant_i);
  assign issue_write_o = pick_write;
  always_comb begin
    if (pick_write) begin
      issue_op_o = write_info_q[write_head_q];
    end else if (pick_read) begin
      issue_op_o = read_head;
    end else begin
      issue_op_o = hit_op;
    end
  end

  // A hit that is not issued in its arrival cycle is queued
  assign hit_pop   = issue_o && pick_hit && !hit_empty;
  assign hit_push  = hit_valid_i && !(issue_o && pick_hit && hit_empty);
  assign read_pop  = issue_o && pick_read;
  assign write_pop = busy_q && second_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      second_write_q <= 1'b0;
      second_access_q <= 1'b0;
      second_row_q <= '0;
      done_q <= 1'b0;
      done_tracker_q <= '0;
      write_wait_q <= '0;
      read_turn_q <= 1'b0;
    end else begin
      busy_q <= issue_o;
      if (issue_o) begin
        second_write_q <= pick_write;
        second_access_q <= !pick_write || write_array;
        second_row_q <= line_row(issue_op_o.set[SetW-1:0], issue_op_o.way[3:2]);
      end

      if (write_pop) begin
        done_q <= 1'b1;
        done_tracker_q <= write_info_q[write_head_q].tracker;
      end else if (done_clear_i) begin
        done_q <= 1'b0;
      end

      if (issue_o && pick_write) begin
        write_wait_q <= '0;
      end else if (issue_o && write_available && write_wait_q != WaitW'(WRITE_WAIT_LIMIT)) begin
        write_wait_q <= write_wait_q + 1'b1;
      end

      if (issue_o && pick_hit) begin
        read_turn_q <= 1'b1;
      end else if (issue_o && pick_read) begin
        read_turn_q <= 1'b0;
      end
    end
  end

  assign done_valid_o   = done_q;
  assign done_tracker_o = done_tracker_q;

  // RAM
  logic                         ram_req;
  logic                         ram_we;
  logic       [     LineRowW:0] ram_addr;
  logic       [BEAT_CODE_W-1:0] ram_wdata;
  logic       [BEAT_CODE_W-1:0] ram_flip;
  data_flip_t                   head_flip;

  always_comb begin
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = {line_row(issue_op_o.set[SetW-1:0], issue_op_o.way[3:2]), 1'b0};
    ram_wdata = write_code_q[write_head_q][0];
    if (busy_q) begin
      ram_req = second_access_q;
      ram_we = second_write_q;
      ram_addr = {second_row_q, 1'b1};
      ram_wdata = write_code_q[write_head_q][1];
    end else if (issue_o) begin
      ram_req = !pick_write || write_array;
      ram_we  = pick_write;
    end
  end

  // Injected bits go into the array copy only. The mask comes from flops, so the RAM's data
  // register sees one more XOR and nothing else.
  assign head_flip = write_flip_q[write_head_q];

  for (genvar word = 0; word < Words; word++) begin : g_flip
    assign ram_flip[word*DataCodeW+:DataCodeW] =
        (head_flip.word == 2'(word) && head_flip.beat == busy_q) ? head_flip.mask : '0;
  end

  // The access is registered before it reaches the macros, because one address drives every
  // macro of the bank. Each beat therefore reaches the RAM one cycle after it is issued.
  logic                   ram_req_q;
  logic                   ram_we_q;
  logic [     LineRowW:0] ram_addr_q;
  logic [BEAT_CODE_W-1:0] ram_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_req_q <= 1'b0;
      ram_we_q  <= 1'b0;
    end else begin
      ram_req_q <= ram_req;
      ram_we_q  <= ram_we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_req) begin
      ram_addr_q  <= ram_addr;
      ram_wdata_q <= ram_wdata ^ ram_flip;
    end
  end

  smn_ram_sp #(
      .WIDTH(BEAT_CODE_W),
      .DEPTH(Rows)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req_q),
      .we_i   (ram_we_q),
      .addr_i (ram_addr_q),
      .wdata_i(ram_wdata_q),
      .rdata_o(rdata_o)
  );

  // Assertions
  `SMN_ASSERT(HitNoOverflow, hit_valid_i |-> !hit_full || hit_pop)
  `SMN_ASSERT(HitIsResponse, hit_valid_i |-> hit_i.dest == DestResponse)
  `SMN_ASSERT(ReadNoOverflow, read_push_i |-> !read_full_o)
  `SMN_ASSERT(WriteNoOverflow, write_push_i |-> !write_full_o)
  `SMN_ASSERT(WriteRespondsOrWrites, write_push_i |-> write_array_i || write_respond_i)
  `SMN_ASSERT(FlipOnlyOnWrites, write_push_i && write_flip_i.mask != '0 |-> write_array_i)
  `SMN_ASSERT(NoIssueWhileBusy, busy_q |-> !issue_o)
  `SMN_ASSERT(OneSinkRequest, $onehot0(sink_request_o))
  `SMN_ASSERT(OnePick, $onehot0({pick_hit, pick_read, pick_write}))
  `SMN_ASSERT(WriteHeadValidAtSecondBeat, busy_q && second_write_q |-> write_count_q != '0)
  `SMN_ASSERT(DoneNotOverwritten, write_pop |-> !done_q)
  `SMN_ASSERT(WriteWaitBounded, write_ok && write_wait_q == WaitW'(WRITE_WAIT_LIMIT) |-> pick_write)
  `SMN_ASSERT(OlderHitsBounded, write_count_q != '0 |-> older_hits_q[write_head_q] <= hit_count)
  `SMN_ASSERT(OlderReadsBounded, write_count_q != '0 |-> older_reads_q[write_head_q] <= read_count)
  `SMN_ASSERT_KNOWN(HitValidKnown, hit_valid_i)
  `SMN_ASSERT_VALID_KNOWN(HitKnown, hit_valid_i, hit_i)
  `SMN_ASSERT_KNOWN(IssueKnown, issue_o)
  `SMN_COVER(HitBypass, issue_o && pick_hit && hit_empty)
  `SMN_COVER(WriteAfterWaitLimit, issue_o && pick_write && (hit_ok || read_ok))
  `SMN_COVER(WriteHeldByOlderRead, write_count_q != '0 && older_reads_q[write_head_q] != '0)

endmodule
