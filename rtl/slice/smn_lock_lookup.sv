// T2 lookup of the lock table
//
// We compare the requested line against every tracker slot and writeback
// entry, name the tail of its holders, and collect the ways that other
// trackers hold in the same set. The answer is registered into T3 for the tag
// pipe. A tracker that already heads its own line's queue is not told to park
// behind its own waiters.

`include "smn_assert.svh"

module smn_lock_lookup
  import smn_pkg::*;
  import smn_slice_pkg::*;
  import smn_lock_pkg::*;
#(
    parameter int unsigned SETS = 2048,
    parameter int unsigned TRACKERS = 48,
    localparam int unsigned SetW = unsigned'($clog2(SETS))
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         query_valid_i,
    input  lock_query_t  query_i,
    output lock_answer_t answer_o,

    // Table state
    input logic       [ TRACKERS-1:0]           a_valid_i,
    input line_addr_t [ TRACKERS-1:0]           a_line_i,
    input link_t      [ TRACKERS-1:0]           a_next_i,
    input logic       [ TRACKERS-1:0]           b_valid_i,
    input line_addr_t [ TRACKERS-1:0]           b_line_i,
    input link_t      [ TRACKERS-1:0]           b_next_i,
    input logic       [WbEntries-1:0]           wb_valid_i,
    input line_addr_t [WbEntries-1:0]           wb_line_i,
    input link_t      [WbEntries-1:0]           wb_next_i,
    input logic       [ TRACKERS-1:0][SetW-1:0] set_i,
    input way_lock_t  [ TRACKERS-1:0]           way_a_i,
    input way_lock_t  [ TRACKERS-1:0]           way_b_i
);

  typedef logic [TRACKERS-1:0] tracker_vec_t;
  typedef logic [WbEntries-1:0] wb_vec_t;

  function automatic tracker_id_t encode_tracker(tracker_vec_t onehot);
    tracker_id_t index;
    index = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      index |= tracker_id_t'(t) & {TrackerIdW{onehot[t]}};
    end
    return index;
  endfunction

  function automatic wb_id_t encode_wb(wb_vec_t onehot);
    wb_id_t index;
    index = '0;
    for (int unsigned w = 0; w < WbEntries; w++) begin
      index |= wb_id_t'(w) & {WbIdW{onehot[w]}};
    end
    return index;
  endfunction

  // Line compare
  tracker_vec_t a_linked, b_linked;
  wb_vec_t wb_linked;
  tracker_vec_t query_own;
  tracker_vec_t query_match_a, query_match_b, query_tail;
  wb_vec_t query_match_wb, query_tail_wb;
  logic query_self;
  lock_answer_t answer_d, answer_q;

  assign query_own = tracker_vec_t'(1) << query_i.tracker;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      a_linked[t] = a_next_i[t].valid;
      b_linked[t] = b_next_i[t].valid;
      query_match_a[t] = a_valid_i[t] && (a_line_i[t] == query_i.line_addr);
      query_match_b[t] = b_valid_i[t] && (b_line_i[t] == query_i.line_addr);
    end
    for (int unsigned w = 0; w < WbEntries; w++) begin
      wb_linked[w] = wb_next_i[w].valid;
      query_match_wb[w] = wb_valid_i[w] && (wb_line_i[w] == query_i.line_addr);
    end
  end

  // A tracker that already holds its own line in slot A heads that line's
  // queue (it was woken, or it parked on another line), so the trackers
  // queued behind it must not make it park again
  assign query_self = |(query_match_a & query_own);
  assign query_tail = ((query_match_a & ~a_linked) | (query_match_b & ~b_linked)) & ~query_own;
  assign query_tail_wb = query_match_wb & ~wb_linked;

  // Answer
  always_comb begin
    answer_d = '0;
    answer_d.line_locked = !query_self && (|((query_match_a | query_match_b) & ~query_own) ||
                                           |query_match_wb);
    if (answer_d.line_locked) begin
      answer_d.tail.wb = |query_tail_wb;
      answer_d.tail.id = encode_tracker(query_tail) | encode_wb(query_tail_wb);
    end
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (!query_own[t] && set_i[t] == query_i.set[SetW-1:0]) begin
        answer_d.way_locked |= way_mask_t'(way_a_i[t].valid) << way_a_i[t].way;
        answer_d.way_locked |= way_mask_t'(way_b_i[t].valid) << way_b_i[t].way;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_q <= '0;
    end else if (query_valid_i) begin
      answer_q <= answer_d;
    end
  end

  assign answer_o = answer_q;

  // Assertions
  `SMN_ASSERT_KNOWN(QueryValidKnown, query_valid_i)
  `SMN_ASSERT_VALID_KNOWN(QueryKnown, query_valid_i, query_i)
  `SMN_ASSERT(QueryTrackerInRange, query_valid_i |-> 32'(query_i.tracker) < TRACKERS)
  `SMN_ASSERT(OneQueryTail, query_valid_i |-> $onehot0({query_tail, query_tail_wb}))

endmodule
