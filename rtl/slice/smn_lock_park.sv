// T5 park check of the lock table
//
// A pass that the tag pipe parks is linked behind the current tail of its
// line, or for a way wait behind the last waiter of that way or else its
// holder. We check against the table as it stands at T5, without the tracker
// or writeback entry whose release is applied this cycle. When no tail is
// left the pass replays instead.

`include "smn_assert.svh"

module smn_lock_park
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

    // Only the lock fields of the result are read
    /* verilator lint_off UNUSEDSIGNAL */
    input lookup_result_t result_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Releases applied this cycle
    input logic        release_valid_i,
    input tracker_id_t release_tracker_i,
    input logic        wb_release_valid_i,
    input wb_id_t      wb_release_id_i,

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
    input way_lock_t  [ TRACKERS-1:0]           way_b_i,
    input logic       [ TRACKERS-1:0]           wait_i,
    input way_t       [ TRACKERS-1:0]           wait_way_i,
    input way_link_t  [ TRACKERS-1:0]           way_next_i,

    output logic                 result_pass_o,
    output logic                 result_park_o,
    output logic                 result_park_way_o,
    output logic [ TRACKERS-1:0] link_a_o,
    output logic [ TRACKERS-1:0] link_b_o,
    output logic [WbEntries-1:0] link_wb_o,
    output logic [ TRACKERS-1:0] way_tail_o,
    output logic                 link_o,
    output logic                 replay_o
);

  typedef logic [TRACKERS-1:0] tracker_vec_t;
  typedef logic [WbEntries-1:0] wb_vec_t;

  // Result decode
  tracker_id_t  result_tracker;
  logic         result_pass;
  logic         result_park;
  logic         result_park_way;
  tracker_vec_t result_own;
  tracker_vec_t leaving_tracker;
  wb_vec_t      leaving_wb;

  assign result_tracker = result_i.tracker;
  assign result_pass = result_i.valid &&
                       (result_i.kind == PassLookup || result_i.kind == PassMaint);
  assign result_park = result_pass &&
                       (result_i.outcome == OutcomePark || result_i.outcome == OutcomeParkWay);
  assign result_park_way = result_i.outcome == OutcomeParkWay;
  assign result_own = result_i.valid ? tracker_vec_t'(1) << result_tracker : '0;
  assign leaving_tracker = release_valid_i ? tracker_vec_t'(1) << release_tracker_i : '0;
  assign leaving_wb = wb_release_valid_i ? wb_vec_t'(1) << wb_release_id_i : '0;

  // Holders of the park line
  tracker_vec_t a_linked, b_linked, way_linked;
  wb_vec_t wb_linked;
  tracker_vec_t park_match_a, park_match_b;
  wb_vec_t park_match_wb;
  tracker_vec_t park_tail_a, park_tail_b;
  wb_vec_t park_tail_wb;
  tracker_vec_t named_tracker;
  wb_vec_t named_wb;
  tracker_vec_t link_a, link_b;
  wb_vec_t link_wb;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      a_linked[t]     = a_next_i[t].valid;
      b_linked[t]     = b_next_i[t].valid;
      way_linked[t]   = way_next_i[t].valid;
      park_match_a[t] = a_valid_i[t] && (a_line_i[t] == result_i.park_line);
      park_match_b[t] = b_valid_i[t] && (b_line_i[t] == result_i.park_line);
    end
    for (int unsigned w = 0; w < WbEntries; w++) begin
      wb_linked[w]     = wb_next_i[w].valid;
      park_match_wb[w] = wb_valid_i[w] && (wb_line_i[w] == result_i.park_line);
    end
  end

  // The tail as the table stands now; a holder whose release is being
  // applied this cycle no longer counts
  assign park_tail_a = park_match_a & ~a_linked & ~result_own & ~leaving_tracker;
  assign park_tail_b = park_match_b & ~b_linked & ~result_own & ~leaving_tracker;
  assign park_tail_wb = park_match_wb & ~wb_linked & ~leaving_wb;

  // OutcomePark names its holder from T2, OutcomeParkWay takes whatever tail
  // the victim's line has now
  assign named_tracker = result_i.park_holder.wb ? '0 :
                         tracker_vec_t'(1) << result_i.park_holder.id;
  assign named_wb = result_i.park_holder.wb ? wb_vec_t'(1) << result_i.park_holder.id : '0;

  always_comb begin
    if (result_park_way) begin
      link_a  = park_tail_a;
      link_b  = park_tail_b;
      link_wb = park_tail_wb;
    end else begin
      link_a  = park_tail_a & named_tracker;
      link_b  = park_tail_b & named_tracker;
      link_wb = park_tail_wb & named_wb;
    end
  end

  // A miss waiting for a way links behind the last waiter of that way, or
  // behind the tracker holding it when nobody waits
  tracker_vec_t way_holder, way_waiter, way_open, way_tail;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      logic same_set;
      same_set = set_i[t] == result_i.set[SetW-1:0];
      way_holder[t] = same_set &&
          ((way_a_i[t].valid && way_a_i[t].way == result_i.way) ||
           (way_b_i[t].valid && way_b_i[t].way == result_i.way));
      way_waiter[t] = wait_i[t] && same_set && wait_way_i[t] == result_i.way;
    end
  end

  assign way_open = ~way_linked & ~result_own & ~leaving_tracker;
  assign way_tail = |(way_waiter & way_open) ? way_waiter & way_open : way_holder & way_open;

  // Link or replay
  logic link;

  assign link = result_park && (result_park_way ? |way_tail : (|link_a || |link_b || |link_wb));

  assign result_pass_o = result_pass;
  assign result_park_o = result_park;
  assign result_park_way_o = result_park_way;
  assign link_a_o = link_a;
  assign link_b_o = link_b;
  assign link_wb_o = link_wb;
  assign way_tail_o = way_tail;
  assign link_o = link;
  assign replay_o = result_park && !link;

  // Assertions
  `SMN_ASSERT_KNOWN(ResultValidKnown, result_i.valid)
  `SMN_ASSERT_VALID_KNOWN(ResultKnown, result_i.valid, {result_i.kind, result_i.tracker,
                                                        result_i.outcome})
  `SMN_ASSERT_VALID_KNOWN(ParkKnown, result_park, {result_i.park_holder, result_i.park_line})
  `SMN_ASSERT(ResultTrackerInRange, result_pass |-> 32'(result_tracker) < TRACKERS)
  `SMN_ASSERT(OneWayHolder, result_park && result_park_way |-> $onehot0(way_holder))
  `SMN_ASSERT(OneWayTail, result_park && result_park_way |-> $onehot0(way_tail))
  `SMN_ASSERT(OneParkTail, result_park |-> $onehot0({park_tail_a | park_tail_b, park_tail_wb}))

  `SMN_COVER(CoverPark, link && !result_park_way)
  `SMN_COVER(CoverParkWay, link && result_park_way)
  `SMN_COVER(CoverReplay, replay_o)
  `SMN_COVER(CoverReplayOnLeaving, result_park && |(park_match_a & leaving_tracker))
  `SMN_COVER(CoverWayQueueBehindWaiter, link && result_park_way && |(way_waiter & way_open))

endmodule
