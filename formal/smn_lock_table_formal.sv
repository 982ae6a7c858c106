// Proof harness of smn_lock_table: three trackers on four lines of two sets, one pass at a time

// The harness plays the tag pipe and the trackers. Each line lives in a fixed way (every lookup
// hits), and a pass goes through T2 to T5 alone, so its outcome follows from the T3 answer: a
// locked line parks behind the tail named there, a free one is taken. A tracker that holds its
// line releases it at a free time, and a parked one waits for its wake.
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
    input logic        [1:0] issue_line_i,
    input logic              release_i,
    input tracker_id_t       release_tracker_i,
    input logic              keep_way_i
);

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
    logic [1:0]  line;
  } stage_t;

  tracker_state_e [TRACKERS-1:0] state_q;
  logic [TRACKERS-1:0][1:0] line_q;
  logic [TRACKERS-1:0] head_q;
  stage_t stage3_q, stage4_q, stage5_q;
  lock_answer_t answer4_q, answer5_q;

  // Table under proof
  logic                          query_valid;
  lock_query_t                   query;
  lock_answer_t                  answer;
  lookup_result_t                result;
  logic                          replay;
  logic                          release_valid;
  lock_release_t                 release_request;
  logic           [TRACKERS-1:0] wake;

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
      .wb_lock_valid_i   (1'b0),
      .wb_lock_id_i      ('0),
      .wb_lock_line_i    ('0),
      .release_valid_i   (release_valid),
      .release_i         (release_request),
      .wb_release_valid_i(1'b0),
      .wb_release_id_i   ('0),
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

  // T2: a new lookup from an idle tracker, or the same lookup again after a wake or a replay
  logic                pipe_empty;
  logic                issue_ok;
  logic [         1:0] issue_line;

  // A tracker released in the previous cycle must not look up yet, because the table applies
  // a release a cycle late and would still show the tracker's own lock. A new request needs
  // its allocation and arbiter stages first, so it never comes that soon.
  logic [TRACKERS-1:0] released_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= '0;
    end else begin
      released_q <= '0;
      if (release_valid) begin
        released_q[release_tracker_i] <= 1'b1;
      end
    end
  end

  assign pipe_empty = !stage3_q.valid && !stage4_q.valid && !stage5_q.valid;
  assign issue_ok = issue_i && pipe_empty && 32'(issue_tracker_i) < TRACKERS &&
                    !released_q[issue_tracker_i] &&
                    (state_q[issue_tracker_i] == Idle || state_q[issue_tracker_i] == Again);
  assign issue_line = (state_q[issue_tracker_i] == Idle) ? issue_line_i : line_q[issue_tracker_i];

  assign query_valid = issue_ok;

  always_comb begin
    query = '0;
    query.tracker = issue_tracker_i;
    query.line_addr = line_addr_t'(issue_line);
    query.set = set_t'(issue_line[0]);
  end

  // T5: park behind the tail named in T3, or take the line in its own way
  always_comb begin
    result = '0;
    result.valid = stage5_q.valid;
    result.kind = PassLookup;
    result.tracker = stage5_q.tracker;
    result.line_addr = line_addr_t'(stage5_q.line);
    result.set = set_t'(stage5_q.line[0]);
    result.way = way_t'(stage5_q.line[1]);
    result.park_line = line_addr_t'(stage5_q.line);
    if (answer5_q.line_locked) begin
      result.outcome = OutcomePark;
      result.park_holder = answer5_q.tail;
    end else begin
      result.outcome = OutcomeDone;
      result.hit = 1'b1;
    end
  end

  // Releases come only from a tracker that holds its line
  assign release_valid = release_i && 32'(release_tracker_i) < TRACKERS &&
                         state_q[release_tracker_i] == Holding;
  assign release_request = '{tracker: release_tracker_i, keep_way: keep_way_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage3_q  <= '0;
      stage4_q  <= '0;
      stage5_q  <= '0;
      answer4_q <= '0;
      answer5_q <= '0;
    end else begin
      stage3_q  <= '{valid: issue_ok, tracker: issue_tracker_i, line: issue_line};
      stage4_q  <= stage3_q;
      stage5_q  <= stage4_q;
      answer4_q <= answer;
      answer5_q <= answer4_q;
    end
  end

  for (genvar t = 0; t < TRACKERS; t++) begin : g_tracker
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[t] <= Idle;
        line_q[t]  <= '0;
        head_q[t]  <= 1'b0;
      end else begin
        if (issue_ok && 32'(issue_tracker_i) == t) begin
          state_q[t] <= InFlight;
          line_q[t]  <= issue_line;
        end
        if (stage5_q.valid && 32'(stage5_q.tracker) == t) begin
          state_q[t] <= !answer5_q.line_locked ? Holding : replay ? Again : Parked;
        end
        if (wake[t]) begin
          state_q[t] <= Again;
          head_q[t]  <= 1'b1;
        end
        if (release_valid && 32'(release_tracker_i) == t) begin
          state_q[t] <= Idle;
          head_q[t]  <= 1'b0;
        end
      end
    end
  end

  // A line with waiters and no tracker at its head is orphaned, which a release may leave for
  // two cycles at most: one to apply the release and one for the registered wake
  logic [3:0] orphaned;
  logic [3:0][1:0] orphaned_for_q;

  always_comb begin
    for (int unsigned line = 0; line < 4; line++) begin
      logic waiters;
      logic head;
      waiters = 1'b0;
      head = 1'b0;
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (32'(line_q[t]) == line) begin
          waiters |= state_q[t] == Parked;
          head |= state_q[t] == Holding || head_q[t];
        end
      end
      orphaned[line] = waiters && !head;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      orphaned_for_q <= '0;
    end else begin
      for (int unsigned line = 0; line < 4; line++) begin
        orphaned_for_q[line] <= !orphaned[line] ? 2'd0 :
            (orphaned_for_q[line] == 2'd3) ? 2'd3 : orphaned_for_q[line] + 2'd1;
      end
    end
  end

  for (genvar line = 0; line < 4; line++) begin : g_line
    WaiterWokenAfterRelease :
    assert property (@(posedge clk_i) disable iff (!rst_ni) orphaned_for_q[line] < 2'd3);
  end

  // Our trackers never take one line twice
  logic [3:0] holders_one;

  always_comb begin
    for (int unsigned line = 0; line < 4; line++) begin
      int unsigned holders;
      holders = 0;
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (32'(line_q[t]) == line && (state_q[t] == Holding || head_q[t])) begin
          holders++;
        end
      end
      holders_one[line] = holders <= 1;
    end
  end

  OneHolderPerLine :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &holders_one);

  // The proof must reach a waiter woken by its holder's release
  WaiterWoken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |wake);

endmodule
