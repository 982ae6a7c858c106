// Proof harness of smn_lock_table: three trackers on eight lines of two sets

// The harness plays the tag pipe, the trackers and the writeback buffer. It keeps its own
// directory, in which set 0 has two ways and set 1 one way, so that two misses can wait for one
// way with three trackers. Lines 0, 1 and 2 are cached after reset. One pass is in the pipe at
// a time, and its result comes with its T3 answer rather than two cycles later, which keeps
// the traces short. A locked line parks behind the tail named in T3, a hit takes its way, and
// a miss takes an unlocked way of its set with the line in it as the victim, or waits for a
// way when all are locked. A dirty victim takes a writeback entry. Trackers and entries
// release at free times.
module smn_lock_table_formal
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned TRACKERS = 3,
    parameter int unsigned SETS = 2
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              issue_i,
    input tracker_id_t       issue_tracker_i,
    input logic        [2:0] issue_line_i,
    input logic              victim_way_i,
    input logic              dirty_i,
    input logic              wb_id_i,
    input logic              release_i,
    input tracker_id_t       release_tracker_i,
    input logic              wb_release_i,
    input logic              wb_release_id_i
);

  localparam int unsigned Lines = 8;
  localparam int unsigned Entries = 2;

  typedef logic [2:0] line_t;

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  typedef enum logic [2:0] {
    Idle,
    InFlight,
    Holding,
    Parked,
    Again
  } tracker_state_e;

  typedef struct packed {
    logic        valid;
    tracker_id_t tracker;
    line_t       line;
  } stage_t;

  tracker_state_e [TRACKERS-1:0]      state_q;
  line_t          [TRACKERS-1:0]      line_q;
  logic           [TRACKERS-1:0]      on_way_q;
  logic           [TRACKERS-1:0]      wait_way_q;
  logic           [TRACKERS-1:0]      own_a_q;
  logic           [TRACKERS-1:0]      own_b_q;
  line_t          [TRACKERS-1:0]      b_line_q;
  logic           [ Entries-1:0]      wb_busy_q;
  line_t          [ Entries-1:0]      wb_line_q;
  line_t          [    SETS-1:0][1:0] dir_q;
  stage_t                             stage_q;

  // Table under proof
  logic                               query_valid;
  lock_query_t                        query;
  lock_answer_t                       answer;
  lookup_result_t                     result;
  logic                               replay;
  logic                               wb_lock_valid;
  logic                               release_valid;
  lock_release_t                      release_request;
  logic                               wb_release_valid;
  logic           [TRACKERS-1:0]      wake;

  smn_lock_table #(
      .SETS    (SETS),
      .TRACKERS(TRACKERS)
  ) u_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .query_valid_i     (query_valid),
      .query_i           (query),
      .answer_o          (answer),
      .result_i          (result),
      .replay_o          (replay),
      .wb_lock_valid_i   (wb_lock_valid),
      .wb_lock_id_i      (wb_id_t'(wb_id_i)),
      .wb_lock_line_i    (line_addr_t'(result.victim_line)),
      .release_valid_i   (release_valid),
      .release_i         (release_request),
      .wb_release_valid_i(wb_release_valid),
      .wb_release_id_i   (wb_id_t'(wb_release_id_i)),
      .wake_o            (wake)
  );

  smn_lock_table_check #(
      .SETS    (SETS),
      .TRACKERS(TRACKERS)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .query_valid_i  (query_valid),
      .query_i        (query),
      .answer_o       (answer),
      .result_i       (result),
      .replay_o       (replay),
      .release_valid_i(release_valid),
      .release_i      (release_request),
      .wake_o         (wake)
  );

  // T2: a new lookup from an idle tracker, or the same lookup again after a wake or a replay.
  // The checker keeps a tracker released in the previous cycle from looking up.
  logic  pipe_empty;
  line_t issue_line;

  // The order tasks ask only for the lines cached at reset, so every lookup hits, and the way
  // tasks only for lines of the one-way set without writebacks. Both keep the traces short
  // enough to reach a second wake.
  logic  line_ok;

`ifdef HITS_ONLY
  assign line_ok = state_q[issue_tracker_i] != Idle || issue_line_i < 3'd3;
`elsif ONE_SET
  assign line_ok = state_q[issue_tracker_i] != Idle || issue_line_i[0];
`else
  assign line_ok = 1'b1;
`endif

  logic writebacks;

`ifdef ONE_SET
  assign writebacks = 1'b0;
`else
  assign writebacks = 1'b1;
`endif

  assign pipe_empty = !stage_q.valid;
  assign query_valid = issue_i && pipe_empty && line_ok && 32'(issue_tracker_i) < TRACKERS &&
                       (state_q[issue_tracker_i] == Idle || state_q[issue_tracker_i] == Again);
  assign issue_line = (state_q[issue_tracker_i] == Idle) ? issue_line_i : line_q[issue_tracker_i];

  always_comb begin
    query = '0;
    query.tracker = issue_tracker_i;
    query.line_addr = line_addr_t'(issue_line);
    query.set = set_t'(issue_line[0]);
  end

  // Result from the T3 answer and the directory, which only this pass changes
  logic  result_set;
  logic  hit;
  logic  hit_way;
  logic  all_locked;
  logic  way;
  logic  park_line;
  logic  park_way;
  logic  entry_free;
  line_t way_line;

  assign result_set = stage_q.line[0];
  assign hit = dir_q[result_set][0] == stage_q.line || (result_set == 1'b0 && hit_way);
  assign hit_way = result_set == 1'b0 && dir_q[0][1] == stage_q.line;
  assign all_locked = answer.way_locked[0] && (result_set || answer.way_locked[1]);
  assign way = hit ? hit_way : result_set ? 1'b0 : all_locked ? victim_way_i :
               answer.way_locked[0] ? 1'b1 : answer.way_locked[1] ? 1'b0 : victim_way_i;
  assign park_line = answer.line_locked;
  assign park_way = !park_line && !hit && all_locked;
  assign way_line = dir_q[result_set][way];
  assign entry_free = !wb_busy_q[wb_id_i];

  always_comb begin
    result = '0;
    result.valid = stage_q.valid;
    result.kind = PassLookup;
    result.tracker = stage_q.tracker;
    result.line_addr = line_addr_t'(stage_q.line);
    result.set = set_t'(result_set);
    result.way = way_t'(way);
    if (park_line) begin
      result.outcome = OutcomePark;
      result.park_holder = answer.tail;
      result.park_line = line_addr_t'(stage_q.line);
    end else if (park_way) begin
      result.outcome   = OutcomeParkWay;
      result.park_line = line_addr_t'(way_line);
    end else begin
      result.outcome = OutcomeDone;
      result.hit = hit;
      result.action.allocate = !hit;
      result.victim_valid = !hit;
      result.victim_line = line_addr_t'(way_line);
      result.victim_wb = !hit && dirty_i && entry_free && writebacks;
      result.victim_wb_id = wb_id_t'(wb_id_i);
    end
  end

  logic done;
  logic linked;

  assign done = stage_q.valid && result.outcome == OutcomeDone;
  assign linked = stage_q.valid && !done && !replay;
  assign wb_lock_valid = stage_q.valid && result.victim_wb;

  // A tracker that holds its line releases it, and keeps the way because the line stays cached.
  // A woken or replayed tracker may also end at once without its lookup, which stands for a
  // flow cut short and keeps the traces of a second wake short. An entry releases once its
  // writeback is done.
  assign release_valid = release_i && 32'(release_tracker_i) < TRACKERS &&
                         (state_q[release_tracker_i] == Holding ||
                          state_q[release_tracker_i] == Again) &&
                         !(query_valid && issue_tracker_i == release_tracker_i);
  assign release_request = '{tracker: release_tracker_i, keep_way: 1'b1};
  assign wb_release_valid = wb_release_i && wb_busy_q[wb_release_id_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= '{valid: query_valid, tracker: issue_tracker_i, line: issue_line};
    end
  end

  // Directory and writeback entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < SETS; s++) begin
        dir_q[s][0] <= line_t'({2'd0, s[0]});
        dir_q[s][1] <= line_t'({2'd1, s[0]});
      end
      wb_busy_q <= '0;
      wb_line_q <= '0;
    end else begin
      if (done && !hit) begin
        dir_q[result_set][way] <= stage_q.line;
      end
      if (wb_release_valid) begin
        wb_busy_q[wb_release_id_i] <= 1'b0;
      end
      if (wb_lock_valid) begin
        wb_busy_q[wb_id_i] <= 1'b1;
        wb_line_q[wb_id_i] <= way_line;
      end
    end
  end

  // Trackers. Slot A holds the requested line from the first result that does not replay. A
  // miss woken from a way queue is handed the line in that way in slot B, and keeps it until
  // its pass settles, as the victim if it evicts that line. An eviction holds its victim in B.
  for (genvar t = 0; t < TRACKERS; t++) begin : g_tracker
    logic own_result;
    logic settles;

    assign own_result = stage_q.valid && 32'(stage_q.tracker) == t;
    assign settles = done || (linked && park_way);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[t] <= Idle;
        line_q[t] <= '0;
        on_way_q[t] <= 1'b0;
        wait_way_q[t] <= 1'b0;
        own_a_q[t] <= 1'b0;
        own_b_q[t] <= 1'b0;
        b_line_q[t] <= '0;
      end else begin
        if (query_valid && 32'(issue_tracker_i) == t) begin
          state_q[t] <= InFlight;
          line_q[t]  <= issue_line;
        end
        if (own_result) begin
          state_q[t] <= done ? Holding : replay ? Again : Parked;
          on_way_q[t] <= park_way;
          wait_way_q[t] <= way;
          if (done || linked) begin
            own_a_q[t] <= 1'b1;
          end
          if (done && !hit) begin
            own_b_q[t]  <= 1'b1;
            b_line_q[t] <= way_line;
          end else if (settles) begin
            own_b_q[t] <= 1'b0;
          end
        end
        if (wake[t]) begin
          state_q[t] <= Again;
          if (on_way_q[t]) begin
            own_b_q[t]  <= 1'b1;
            b_line_q[t] <= dir_q[line_q[t][0]][wait_way_q[t]];
          end
        end
        if (release_valid && 32'(release_tracker_i) == t) begin
          state_q[t] <= Idle;
          own_a_q[t] <= 1'b0;
          own_b_q[t] <= 1'b0;
        end
      end
    end
  end

  // Heads and waiters of every line. A head holds the line in slot A and is not parked on it,
  // or holds it in slot B, or is a writeback entry.
  logic [Lines-1:0] waiters;
  logic [Lines-1:0] one_head;
  logic [Lines-1:0] orphaned;

  always_comb begin
    for (int unsigned line = 0; line < Lines; line++) begin
      int unsigned heads;
      heads = 0;
      waiters[line] = 1'b0;
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (32'(line_q[t]) == line && state_q[t] == Parked && !on_way_q[t]) begin
          waiters[line] = 1'b1;
        end
        if (32'(line_q[t]) == line && own_a_q[t] && !(state_q[t] == Parked && !on_way_q[t])) begin
          heads++;
        end
        if (32'(b_line_q[t]) == line && own_b_q[t]) begin
          heads++;
        end
      end
      for (int unsigned e = 0; e < Entries; e++) begin
        if (32'(wb_line_q[e]) == line && wb_busy_q[e]) begin
          heads++;
        end
      end
      orphaned[line] = waiters[line] && heads == 0;
      one_head[line] = heads <= 1 || (heads == 2 && wb_held(line));
    end
  end

  // An entry queues right behind the eviction of its line, so the two are both counted until
  // the tracker leaves
  function automatic logic wb_held(int unsigned line);
    logic entry;
    logic victim;
    entry  = 1'b0;
    victim = 1'b0;
    for (int unsigned e = 0; e < Entries; e++) begin
      entry |= wb_busy_q[e] && 32'(wb_line_q[e]) == line;
    end
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      victim |= own_b_q[t] && 32'(b_line_q[t]) == line;
    end
    return entry && victim;
  endfunction

  // A line with waiters and no head is orphaned, which a release may leave for two cycles at
  // most: one to apply the release and one for the registered wake
  logic [Lines-1:0][1:0] orphaned_for_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      orphaned_for_q <= '0;
    end else begin
      for (int unsigned line = 0; line < Lines; line++) begin
        orphaned_for_q[line] <= !orphaned[line] ? 2'd0 :
            (orphaned_for_q[line] == 2'd3) ? 2'd3 : orphaned_for_q[line] + 2'd1;
      end
    end
  end

  for (genvar line = 0; line < Lines; line++) begin : g_line
    WaiterWokenAfterRelease :
    assert property (@(posedge clk_i) disable iff (!rst_ni) orphaned_for_q[line] < 2'd3);
  end

  OneHeadPerLine :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &one_head);

  // With no tracker running and no writeback pending, nothing can wake a waiter later, so
  // every parked tracker must be woken within two cycles
  logic       stalled;
  logic [1:0] stalled_for_q;

  always_comb begin
    logic parked;
    logic running;
    parked  = 1'b0;
    running = |wb_busy_q;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      parked |= state_q[t] == Parked;
      running |= state_q[t] != Parked && state_q[t] != Idle;
    end
    stalled = parked && !running;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_for_q <= '0;
    end else begin
      stalled_for_q <= !stalled ? 2'd0 : (stalled_for_q == 2'd3) ? 2'd3 : stalled_for_q + 2'd1;
    end
  end

  NoStall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stalled_for_q < 2'd3);

`ifdef FORMAL
  // What the cover task must reach
  logic [TRACKERS-1:0] woken_line;
  logic [TRACKERS-1:0] woken_way;
  logic                entry_wake;
  logic [         1:0] wb_release_q;

  // The table applies the release in the next cycle and wakes in the one after
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_release_q <= '0;
    end else begin
      wb_release_q <= {wb_release_q[0], wb_release_valid};
    end
  end

  logic [TRACKERS-1:0] cached;

  for (genvar t = 0; t < TRACKERS; t++) begin : g_woken
    assign cached[t] = dir_q[line_q[t][0]][0] == line_q[t] || (!line_q[t][0] && dir_q[0][1] == line_q[t]);
    assign woken_line[t] = wake[t] && state_q[t] == Parked && !on_way_q[t];
    assign woken_way[t] = wake[t] && state_q[t] == Parked && on_way_q[t];
  end

  assign entry_wake = |woken_line && wb_release_q[1];

  LineWaiterWoken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |woken_line);
  Orphaned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) orphaned_for_q != '0);
`ifndef HITS_ONLY
  WayWaiterWoken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |woken_way);
`ifndef ONE_SET
  WokenByEntry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entry_wake);
`endif

  EvictedLineWaiterWoken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(woken_line & ~cached));
`endif
`endif

endmodule
