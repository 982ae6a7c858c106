// Wake and lock checker for smn_lock_table, used by the proof and bound into simulation

// We rebuild from the ports which tracker waits, on what, and since when. A tracker is woken
// only while it waits and at most once per park, waiters of one line or one way are woken in
// the order they parked, and a query never finds free a line that another tracker holds in
// slot A (as requester or waiter) and has not released.
module smn_lock_table_check
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned SETS = 2048,
    parameter int unsigned TRACKERS = 48,
    localparam int unsigned SetW = unsigned'($clog2(SETS))
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          query_valid_i,
    input lock_query_t                   query_i,
    input lock_answer_t                  answer_o,
    input lookup_result_t                result_i,
    input logic                          replay_o,
    input logic                          release_valid_i,
    input lock_release_t                 release_i,
    input logic           [TRACKERS-1:0] wake_o
);

  typedef logic [TRACKERS-1:0] tracker_vec_t;

  // Results seen in T5
  logic         pass;
  logic         park;
  logic         linked;
  logic         takes_line;
  tracker_vec_t result_own;
  tracker_vec_t released;

  assign pass = result_i.valid && (result_i.kind == PassLookup || result_i.kind == PassMaint);
  assign park = pass && (result_i.outcome == OutcomePark || result_i.outcome == OutcomeParkWay);
  assign linked = park && !replay_o;
  assign takes_line = pass && ((result_i.outcome == OutcomeDone &&
                                (result_i.hit || result_i.action.allocate)) ||
                               (linked && (result_i.outcome == OutcomePark ||
                                           result_i.kind == PassLookup)));
  assign result_own = result_i.valid ? tracker_vec_t'(1) << result_i.tracker : '0;
  assign released = release_valid_i ? tracker_vec_t'(1) << release_i.tracker : '0;

  // Waiters, what they wait for, and who parked before whom
  tracker_vec_t waiting_q;
  tracker_vec_t on_way_q;
  line_addr_t [TRACKERS-1:0] wait_line_q;
  logic [TRACKERS-1:0][SetW-1:0] wait_set_q;
  way_t [TRACKERS-1:0] wait_way_q;
  tracker_vec_t [TRACKERS-1:0] ahead_q;

  // Line held in slot A, from the result that took it to the release
  tracker_vec_t holds_q;
  line_addr_t [TRACKERS-1:0] held_line_q;

  for (genvar t = 0; t < TRACKERS; t++) begin : g_tracker
    logic parks_here;
    logic same_queue;

    assign parks_here = linked && result_own[t];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waiting_q[t] <= 1'b0;
        on_way_q[t] <= 1'b0;
        wait_line_q[t] <= '0;
        wait_set_q[t] <= '0;
        wait_way_q[t] <= '0;
      end else if (parks_here) begin
        waiting_q[t] <= 1'b1;
        on_way_q[t] <= result_i.outcome == OutcomeParkWay;
        wait_line_q[t] <= result_i.park_line;
        wait_set_q[t] <= result_i.set[SetW-1:0];
        wait_way_q[t] <= result_i.way;
      end else if (wake_o[t]) begin
        waiting_q[t] <= 1'b0;
      end
    end

    // Trackers already waiting in the queue this one joins
    for (genvar u = 0; u < TRACKERS; u++) begin : g_ahead
      logic same;

      assign same = (result_i.outcome == OutcomeParkWay)
          ? on_way_q[u] && wait_set_q[u] == result_i.set[SetW-1:0] && wait_way_q[u] == result_i.way
          : !on_way_q[u] && wait_line_q[u] == result_i.park_line;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ahead_q[t][u] <= 1'b0;
        end else if (parks_here) begin
          ahead_q[t][u] <= u != t && waiting_q[u] && !wake_o[u] && same;
        end else if (wake_o[u]) begin
          ahead_q[t][u] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        holds_q[t] <= 1'b0;
        held_line_q[t] <= '0;
      end else if (released[t]) begin
        holds_q[t] <= 1'b0;
      end else if (takes_line && result_own[t] && !holds_q[t]) begin
        holds_q[t] <= 1'b1;
        held_line_q[t] <= result_i.line_addr;
      end
    end

    // Woken only while waiting, and after every tracker that parked ahead in the same queue
    WakeOnlyWaiter :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !wake_o[t] || waiting_q[t]);
    WakeInOrder :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !wake_o[t] || (ahead_q[t] & waiting_q & ~wake_o) == '0);
  end

  // A query answer registered in T3 for the query of T2
  logic         asked_q;
  lock_query_t  query_q;
  tracker_vec_t others_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q  <= 1'b0;
      query_q  <= '0;
      others_q <= '0;
    end else begin
      asked_q <= query_valid_i;
      if (query_valid_i) begin
        query_q <= query_i;
        for (int unsigned t = 0; t < TRACKERS; t++) begin
          others_q[t] <= holds_q[t] && held_line_q[t] == query_i.line_addr &&
                         32'(query_i.tracker) != t;
        end
      end
    end
  end

  logic self_held;

  always_comb begin
    self_held = 1'b0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (32'(query_q.tracker) == t && holds_q[t] && held_line_q[t] == query_q.line_addr) begin
        self_held = 1'b1;
      end
    end
  end

  // A tracker heading its own line is told it is free, whoever waits behind it
  LineHeldIsLocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !asked_q || others_q == '0 || self_held || answer_o.line_locked);

  // Only a park can be replayed
  ReplayOnlyPark :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !replay_o || park);

  // The table applies a release a cycle late, so a tracker released in one cycle must not look
  // up in the next, or it would still find its own lock in slot A. The slice relies on its
  // allocation and arbiter stages for this.
  tracker_vec_t released_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= '0;
    end else begin
      released_q <= released;
    end
  end

`ifdef FORMAL
  NoQueryAfterRelease :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !query_valid_i || !released_q[query_i.tracker]);
`else
  NoQueryAfterRelease :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !query_valid_i || !released_q[query_i.tracker]);
`endif

`ifdef FORMAL
  // The proof must reach a wake behind another waiter of the same line or way, a second wake
  // of one line, an answer for a line another tracker holds, and a replay
  tracker_vec_t behind_q;
  tracker_vec_t behind_way_q;
  logic         woken_valid_q;
  line_addr_t   woken_line_q;
  tracker_id_t  woken_tracker_q;
  logic         second_wake;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      behind_q <= '0;
      behind_way_q <= '0;
      woken_valid_q <= 1'b0;
      woken_line_q <= '0;
      woken_tracker_q <= '0;
    end else begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (linked && result_own[t]) begin
          behind_q[t] <= 1'b0;
          behind_way_q[t] <= 1'b0;
          for (int unsigned u = 0; u < TRACKERS; u++) begin
            if (u != t && waiting_q[u] && !wake_o[u] && result_i.outcome == OutcomePark &&
                !on_way_q[u] && wait_line_q[u] == result_i.park_line) begin
              behind_q[t] <= 1'b1;
            end
            if (u != t && waiting_q[u] && !wake_o[u] && result_i.outcome == OutcomeParkWay &&
                on_way_q[u] && wait_set_q[u] == result_i.set[SetW-1:0] &&
                wait_way_q[u] == result_i.way) begin
              behind_way_q[t] <= 1'b1;
            end
          end
        end
        if (wake_o[t] && waiting_q[t] && !on_way_q[t]) begin
          woken_valid_q <= 1'b1;
          woken_line_q <= wait_line_q[t];
          woken_tracker_q <= tracker_id_t'(t);
        end
      end
    end
  end

  always_comb begin
    second_wake = 1'b0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (wake_o[t] && waiting_q[t] && !on_way_q[t] && woken_valid_q &&
          wait_line_q[t] == woken_line_q && 32'(woken_tracker_q) != t) begin
        second_wake = 1'b1;
      end
    end
  end

  // Only the hit-only and one-set tasks reach these within their depth
`ifdef HITS_ONLY
  WokenBehindWaiter :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(wake_o & behind_q));
  SecondWakeOfLine :
  cover property (@(posedge clk_i) disable iff (!rst_ni) second_wake);
`endif
`ifdef ONE_SET
  WokenBehindWayWaiter :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(wake_o & behind_way_q));
`endif

  AnswerForHeldLine :
  cover property (@(posedge clk_i) disable iff (!rst_ni) asked_q && others_q != '0 && !self_held);
  Replayed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) replay_o);
`endif

endmodule

`ifndef FORMAL
bind smn_lock_table smn_lock_table_check #(
    .SETS    (SETS),
    .TRACKERS(TRACKERS)
) u_lock_table_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .query_valid_i  (query_valid_i),
    .query_i        (query_i),
    .answer_o       (answer_o),
    .result_i       (result_i),
    .replay_o       (replay_o),
    .release_valid_i(release_valid_i),
    .release_i      (release_i),
    .wake_o         (wake_o)
);
`endif
