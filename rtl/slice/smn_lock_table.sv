// Line locks, way queues and retry chains of one slice
//
// Every tracker can lock two lines, its requested line in slot A and in slot B
// a victim or the line in a way it was handed, and every writeback entry locks
// its line until AXI B. The holders of one line form a FIFO of successor links,
// and so do the misses waiting for one way, behind the tracker that holds it. A
// waiting miss gets the way together with the line in it, ahead of that line's
// waiters. Releases are applied a cycle late, and a park at T5 is checked
// against the table as it is then, so a pass whose holder left meanwhile
// replays.

`include "smn_assert.svh"

module smn_lock_table
  import smn_pkg::*;
  import smn_slice_pkg::*;
  import smn_lock_pkg::*;
#(
    parameter int unsigned SETS = 2048,
    parameter int unsigned TRACKERS = 48
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup in T2, answer in T3
    input  logic         query_valid_i,
    input  lock_query_t  query_i,
    output lock_answer_t answer_o,

    // Lookup result in T5; the table reads only its lock fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_result_t result_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           replay_o,

    // Writeback entry taken by the same T5 result
    input logic       wb_lock_valid_i,
    input wb_id_t     wb_lock_id_i,
    input line_addr_t wb_lock_line_i,

    // Releases
    input logic          release_valid_i,
    input lock_release_t release_i,
    input logic          wb_release_valid_i,
    input wb_id_t        wb_release_id_i,

    output logic [TRACKERS-1:0] wake_o
);

  localparam int unsigned SetW = unsigned'($clog2(SETS));
  localparam int unsigned Handovers = 4;

  typedef logic [SetW-1:0] set_index_t;
  typedef logic [TRACKERS-1:0] tracker_vec_t;
  typedef logic [WbEntries-1:0] wb_vec_t;

  // A way handed to the head of its queue, with the line in it when that
  // line stays cached, so the head holds the line ahead of its other waiters
  typedef struct packed {
    logic        valid;
    tracker_id_t to;
    way_lock_t   way;
    logic        line_valid;
    line_addr_t  line;
    link_t       next;
  } way_pass_t;

  // A successor that becomes the head of its line, with the way lock it gets
  typedef struct packed {
    link_t     link;
    way_lock_t way;
  } handover_t;

  // ---------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------

  tracker_vec_t a_valid_q, a_valid_d;
  line_addr_t [TRACKERS-1:0] a_line_q, a_line_d;
  link_t [TRACKERS-1:0] a_next_q, a_next_d;
  tracker_vec_t b_valid_q, b_valid_d;
  line_addr_t [TRACKERS-1:0] b_line_q, b_line_d;
  link_t [TRACKERS-1:0] b_next_q, b_next_d;
  way_lock_t [TRACKERS-1:0] way_a_q, way_a_d;
  way_lock_t [TRACKERS-1:0] way_b_q, way_b_d;
  set_index_t [TRACKERS-1:0] set_q, set_d;
  tracker_vec_t parked_q, parked_d;
  tracker_vec_t wait_q, wait_d;
  tracker_vec_t handed_q, handed_d;
  way_t [TRACKERS-1:0] wait_way_q, wait_way_d;
  way_link_t [TRACKERS-1:0] way_next_q, way_next_d;
  wb_vec_t wb_valid_q, wb_valid_d;
  line_addr_t [WbEntries-1:0] wb_line_q, wb_line_d;
  link_t [WbEntries-1:0] wb_next_q, wb_next_d;

  // A tracker's locks as one word, read through the one-hot of the leaving
  // tracker and of the tracker in T5. A tracker or entry number past the
  // table gives an empty select and reads as empty.
  typedef struct packed {
    line_addr_t a_line;
    line_addr_t b_line;
    link_t      a_next;
    link_t      b_next;
    way_lock_t  way_a;
    way_lock_t  way_b;
    way_link_t  way_next;
  } tracker_locks_t;

  tracker_locks_t [TRACKERS-1:0] locks;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      locks[t] = '{
          a_line: a_line_q[t],
          b_line: b_line_q[t],
          a_next: a_next_q[t],
          b_next: b_next_q[t],
          way_a: way_a_q[t],
          way_b: way_b_q[t],
          way_next: way_next_q[t]
      };
    end
  end

  // ---------------------------------------------------------------------
  // Registered releases
  // ---------------------------------------------------------------------

  logic          release_q;
  lock_release_t release_data_q;
  logic          wb_release_q;
  wb_id_t        wb_release_id_q;
  tracker_vec_t  leaving_tracker;
  wb_vec_t       leaving_wb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= 1'b0;
      release_data_q <= '0;
      wb_release_q <= 1'b0;
      wb_release_id_q <= '0;
    end else begin
      release_q <= release_valid_i;
      wb_release_q <= wb_release_valid_i;
      if (release_valid_i) begin
        release_data_q <= release_i;
      end
      if (wb_release_valid_i) begin
        wb_release_id_q <= wb_release_id_i;
      end
    end
  end

  assign leaving_tracker = release_q ? tracker_vec_t'(1) << release_data_q.tracker : '0;
  assign leaving_wb = wb_release_q ? wb_vec_t'(1) << wb_release_id_q : '0;

  // Locks of the tracker and the entry that are let go this cycle
  logic       leave_a_valid;
  logic       leave_b_valid;
  link_t      leave_a_next;
  link_t      leave_b_next;
  way_lock_t  leave_way_a;
  way_lock_t  leave_way_b;
  link_t      leave_wb_next;
  line_addr_t leave_a_line;
  way_link_t  leave_way_next;

  assign leave_a_valid = |(a_valid_q & leaving_tracker);
  assign leave_b_valid = |(b_valid_q & leaving_tracker);
  // The leaving tracker's victim line is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  tracker_locks_t leave_locks;
  /* verilator lint_on UNUSEDSIGNAL */

  smn_onehot_mux #(
      .N(TRACKERS),
      .T(tracker_locks_t)
  ) u_leave_locks (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .in_i    (locks),
      .select_i(leaving_tracker),
      .out_o   (leave_locks)
  );

  smn_onehot_mux #(
      .N(WbEntries),
      .T(link_t)
  ) u_leave_wb_next (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .in_i    (wb_next_q),
      .select_i(leaving_wb),
      .out_o   (leave_wb_next)
  );

  assign leave_a_next = leave_locks.a_next;
  assign leave_b_next = leave_locks.b_next;
  assign leave_way_a = leave_locks.way_a;
  assign leave_way_b = leave_locks.way_b;
  assign leave_a_line = leave_locks.a_line;
  assign leave_way_next = leave_locks.way_next;

  // ---------------------------------------------------------------------
  // T2 lookup, answer registered into T3
  // ---------------------------------------------------------------------

  smn_lock_lookup #(
      .SETS    (SETS),
      .TRACKERS(TRACKERS)
  ) u_lookup (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .query_valid_i(query_valid_i),
      .query_i      (query_i),
      .answer_o     (answer_o),
      .a_valid_i    (a_valid_q),
      .a_line_i     (a_line_q),
      .a_next_i     (a_next_q),
      .b_valid_i    (b_valid_q),
      .b_line_i     (b_line_q),
      .b_next_i     (b_next_q),
      .wb_valid_i   (wb_valid_q),
      .wb_line_i    (wb_line_q),
      .wb_next_i    (wb_next_q),
      .set_i        (set_q),
      .way_a_i      (way_a_q),
      .way_b_i      (way_b_q)
  );

  // ---------------------------------------------------------------------
  // T5 park check
  // ---------------------------------------------------------------------

  tracker_id_t  result_tracker;
  logic         result_pass;
  logic         result_park;
  logic         result_park_way;
  tracker_vec_t result_own;
  tracker_vec_t link_a, link_b;
  wb_vec_t      link_wb;
  tracker_vec_t way_tail;
  logic         link;

  assign result_tracker = result_i.tracker;
  assign result_own = result_i.valid ? tracker_vec_t'(1) << result_tracker : '0;

  smn_lock_park #(
      .SETS    (SETS),
      .TRACKERS(TRACKERS)
  ) u_park (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .result_i          (result_i),
      .release_valid_i   (release_q),
      .release_tracker_i (release_data_q.tracker),
      .wb_release_valid_i(wb_release_q),
      .wb_release_id_i   (wb_release_id_q),
      .a_valid_i         (a_valid_q),
      .a_line_i          (a_line_q),
      .a_next_i          (a_next_q),
      .b_valid_i         (b_valid_q),
      .b_line_i          (b_line_q),
      .b_next_i          (b_next_q),
      .wb_valid_i        (wb_valid_q),
      .wb_line_i         (wb_line_q),
      .wb_next_i         (wb_next_q),
      .set_i             (set_q),
      .way_a_i           (way_a_q),
      .way_b_i           (way_b_q),
      .wait_i            (wait_q),
      .wait_way_i        (wait_way_q),
      .way_next_i        (way_next_q),
      .result_pass_o     (result_pass),
      .result_park_o     (result_park),
      .result_park_way_o (result_park_way),
      .link_a_o          (link_a),
      .link_b_o          (link_b),
      .link_wb_o         (link_wb),
      .way_tail_o        (way_tail),
      .link_o            (link),
      .replay_o          (replay_o)
  );

  // ---------------------------------------------------------------------
  // T5 installs
  // ---------------------------------------------------------------------

  logic       done;
  logic       takes_way;
  logic       evicts;
  logic       keeps_b;
  logic       moves_b;
  logic       own_a_valid;
  logic       own_b_valid;
  line_addr_t own_a_line;
  line_addr_t own_b_line;
  link_t      own_a_next;
  link_t      own_b_next;
  way_lock_t  own_way_a;
  way_lock_t  own_way_b;
  way_link_t  own_way_next;

  assign own_a_valid = |(a_valid_q & result_own);
  assign own_b_valid = |(b_valid_q & result_own);
  tracker_locks_t own_locks;

  smn_onehot_mux #(
      .N(TRACKERS),
      .T(tracker_locks_t)
  ) u_own_locks (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .in_i    (locks),
      .select_i(result_own),
      .out_o   (own_locks)
  );

  assign own_a_line = own_locks.a_line;
  assign own_b_line = own_locks.b_line;
  assign own_a_next = own_locks.a_next;
  assign own_b_next = own_locks.b_next;
  assign own_way_a = own_locks.way_a;
  assign own_way_b = own_locks.way_b;
  assign own_way_next = own_locks.way_next;

  // A flush of one way has no line of its own, so when it waits for a locked
  // way it only joins the way's queue
  logic installs_a;

  assign installs_a = takes_way || (link && (!result_park_way || result_i.kind == PassLookup));
  assign done = result_pass && result_i.outcome == OutcomeDone;
  assign takes_way = done && (result_i.hit || result_i.action.allocate);
  assign evicts = done && result_i.action.allocate && result_i.victim_valid;

  // A flush of one way that was handed the way from its queue holds the line
  // in it in slot B already. When its pass hits that line, the lock moves to
  // slot A together with its successors. Taking a fresh lock in A and handing
  // B on would give the line two heads, and the step's CleanInvalid would then
  // run beside the request woken behind it.
  logic adopts_b;

  assign adopts_b = takes_way && result_i.hit && !own_a_valid && own_b_valid &&
                    own_b_line == result_i.line_addr;

  // A tracker handed a way from its queue holds the line in it in slot B. It
  // keeps that lock if it now evicts that very line, and otherwise passes the
  // line and the way on as soon as its pass settles, to the next miss of the
  // way's queue or else to the line's successor
  logic settles;
  logic keeps_way_b;
  logic leaves_way_b;

  assign settles = done || (result_pass && result_i.outcome == OutcomeError) ||
                   (link && result_park_way);
  assign keeps_b = own_b_valid && evicts && own_b_line == result_i.victim_line;
  assign moves_b = own_b_valid && !keeps_b && !adopts_b && settles;
  assign keeps_way_b = own_way_b.valid && takes_way && result_i.way == own_way_b.way;
  assign leaves_way_b = own_way_b.valid && !keeps_way_b && settles;

  // The tracker's two slots as this result leaves them, for the writeback
  // entry that queues behind one of them
  logic       a_after_valid;
  logic       b_after_valid;
  line_addr_t a_after_line;
  line_addr_t b_after_line;
  link_t      a_after_next;
  link_t      b_after_next;

  assign a_after_valid = own_a_valid || installs_a;
  assign a_after_line = own_a_valid ? own_a_line : result_i.line_addr;
  assign a_after_next = own_a_valid ? own_a_next : adopts_b ? own_b_next : '0;
  assign b_after_valid = evicts || (own_b_valid && !moves_b && !adopts_b);
  assign b_after_line = (evicts && !keeps_b) ? result_i.victim_line : own_b_line;
  assign b_after_next  = (own_b_valid && !moves_b && !adopts_b && !(evicts && !keeps_b)) ?
      own_b_next : '0;

  // ---------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------

  handover_t [Handovers-1:0] handover;
  logic keep_way;
  way_pass_t release_pass;
  way_pass_t result_pass_on;
  tracker_vec_t wake_d, wake_q;
  tracker_vec_t wb_pred_a, wb_pred_b;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      wb_pred_a[t] = a_valid_q[t] && a_next_q[t].valid && a_next_q[t].holder.wb &&
                     a_next_q[t].holder.id == wb_release_id_q;
      wb_pred_b[t] = b_valid_q[t] && b_next_q[t].valid && b_next_q[t].holder.wb &&
                     b_next_q[t].holder.id == wb_release_id_q;
    end
    wb_pred_a &= ~leaving_tracker;
    wb_pred_b &= ~leaving_tracker;
  end

  always_comb begin
    a_valid_d = a_valid_q;
    a_line_d = a_line_q;
    a_next_d = a_next_q;
    b_valid_d = b_valid_q;
    b_line_d = b_line_q;
    b_next_d = b_next_q;
    way_a_d = way_a_q;
    way_b_d = way_b_q;
    set_d = set_q;
    parked_d = parked_q;
    wb_valid_d = wb_valid_q;
    wb_line_d = wb_line_q;
    wb_next_d = wb_next_q;
    wait_d = wait_q;
    handed_d = handed_q;
    wait_way_d = wait_way_q;
    way_next_d = way_next_q;
    handover = '0;
    release_pass = '0;
    result_pass_on = '0;
    wake_d = '0;

    // Tracker release. A miss queued on the way comes before the waiters on
    // the line kept in it, which then queue behind that miss.
    // A way lock handed down with the line, and not taken again by the
    // tracker's own pass, still covers that line in the way when the tracker
    // ends without using it, for example with an error. It passes on like a
    // kept way, because a miss could otherwise evict the line while its next
    // holder waits to run.
    keep_way = release_data_q.keep_way || |(handed_q & leaving_tracker);

    if (release_q) begin
      if (leave_way_next.valid) begin
        release_pass.valid = 1'b1;
        release_pass.to = leave_way_next.id;
        release_pass.way = leave_way_a;
        if (leave_a_valid && keep_way && leave_way_a.valid) begin
          release_pass.line_valid = 1'b1;
          release_pass.line = leave_a_line;
          release_pass.next = leave_a_next;
        end
      end
      if (leave_a_valid && !release_pass.line_valid) begin
        handover[0].link = leave_a_next;
        if (keep_way && !leave_way_next.valid) begin
          handover[0].way = leave_way_a;
        end
      end
      if (leave_b_valid) begin
        handover[1].link = leave_b_next;
        handover[1].way  = leave_way_b;
      end
      a_valid_d[release_data_q.tracker] = 1'b0;
      a_next_d[release_data_q.tracker] = '0;
      b_valid_d[release_data_q.tracker] = 1'b0;
      b_next_d[release_data_q.tracker] = '0;
      way_a_d[release_data_q.tracker] = '0;
      way_b_d[release_data_q.tracker] = '0;
      parked_d[release_data_q.tracker] = 1'b0;
      way_next_d[release_data_q.tracker] = '0;
      handed_d[release_data_q.tracker] = 1'b0;
    end

    // Writeback release: behind a tracker still evicting the line, the entry
    // is cut out of the chain; at the head, its successor is woken
    if (wb_release_q) begin
      if (|wb_pred_a || |wb_pred_b) begin
        for (int unsigned t = 0; t < TRACKERS; t++) begin
          if (wb_pred_a[t]) begin
            a_next_d[t] = leave_wb_next;
          end
          if (wb_pred_b[t]) begin
            b_next_d[t] = leave_wb_next;
          end
        end
      end else begin
        handover[2].link = leave_wb_next;
      end
      wb_valid_d[wb_release_id_q] = 1'b0;
      wb_next_d[wb_release_id_q]  = '0;
    end

    // T5 result
    if (installs_a && !own_a_valid) begin
      a_valid_d[result_tracker] = 1'b1;
      a_line_d[result_tracker]  = result_i.line_addr;
      a_next_d[result_tracker]  = adopts_b ? own_b_next : '0;
    end
    if (adopts_b) begin
      b_valid_d[result_tracker] = 1'b0;
      b_next_d[result_tracker]  = '0;
    end
    if (takes_way || link) begin
      set_d[result_tracker] = result_i.set[SetW-1:0];
    end
    if (takes_way) begin
      handed_d[result_tracker] = 1'b0;
      way_a_d[result_tracker]  = '{valid: 1'b1, way: result_i.way};
    end
    if (leaves_way_b && own_way_next.valid) begin
      result_pass_on.valid = 1'b1;
      result_pass_on.to = own_way_next.id;
      result_pass_on.way = own_way_b;
      result_pass_on.line_valid = moves_b;
      result_pass_on.line = own_b_line;
      result_pass_on.next = own_b_next;
      way_next_d[result_tracker] = '0;
    end
    if (moves_b) begin
      if (!result_pass_on.valid) begin
        handover[3].link = own_b_next;
        handover[3].way  = own_way_b;
      end
      b_valid_d[result_tracker] = 1'b0;
      b_next_d[result_tracker]  = '0;
    end
    if (keeps_b || keeps_way_b || leaves_way_b) begin
      way_b_d[result_tracker] = '0;
    end
    if (evicts && !keeps_b) begin
      b_valid_d[result_tracker] = 1'b1;
      b_line_d[result_tracker]  = result_i.victim_line;
      b_next_d[result_tracker]  = '0;
    end
    if (link) begin
      parked_d[result_tracker] = 1'b1;
      if (result_park_way) begin
        wait_d[result_tracker] = 1'b1;
        wait_way_d[result_tracker] = result_i.way;
      end
    end

    // The new writeback entry queues right behind the tracker slot that
    // holds its line, so waiters on that line wait for both
    if (wb_lock_valid_i) begin
      wb_valid_d[wb_lock_id_i] = 1'b1;
      wb_line_d[wb_lock_id_i]  = wb_lock_line_i;
      wb_next_d[wb_lock_id_i]  = '0;
      if (b_after_valid && b_after_line == wb_lock_line_i) begin
        wb_next_d[wb_lock_id_i] = b_after_next;
        b_next_d[result_tracker] = '{
            valid: 1'b1,
            holder: '{wb: 1'b1, id: wb_lock_id_i},
            in_b: 1'b0
        };
      end else if (a_after_valid && a_after_line == wb_lock_line_i) begin
        wb_next_d[wb_lock_id_i] = a_after_next;
        a_next_d[result_tracker] = '{
            valid: 1'b1,
            holder: '{wb: 1'b1, id: wb_lock_id_i},
            in_b: 1'b0
        };
      end
    end

    // Link behind the tail
    if (link && result_park_way) begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (way_tail[t]) begin
          way_next_d[t] = '{valid: 1'b1, id: result_tracker};
        end
      end
    end
    if (link && !result_park_way) begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (link_a[t]) begin
          a_next_d[t] = '{valid: 1'b1, holder: '{wb: 1'b0, id: result_tracker}, in_b: 1'b0};
        end
        if (link_b[t]) begin
          b_next_d[t] = '{valid: 1'b1, holder: '{wb: 1'b0, id: result_tracker}, in_b: 1'b0};
        end
      end
      for (int unsigned w = 0; w < WbEntries; w++) begin
        if (link_wb[w]) begin
          wb_next_d[w] = '{valid: 1'b1, holder: '{wb: 1'b0, id: result_tracker}, in_b: 1'b0};
        end
      end
    end

    // Heads of way queues: wake them with the way and the line in it
    for (int unsigned i = 0; i < 2; i++) begin
      way_pass_t pass;
      pass = (i == 0) ? release_pass : result_pass_on;
      if (pass.valid) begin
        wake_d[pass.to]   = 1'b1;
        parked_d[pass.to] = 1'b0;
        wait_d[pass.to]   = 1'b0;
        way_b_d[pass.to]  = pass.way;
        if (pass.line_valid) begin
          b_valid_d[pass.to] = 1'b1;
          b_line_d[pass.to]  = pass.line;
          b_next_d[pass.to]  = pass.next;
        end
      end
    end

    // Successors that became heads: wake them and hand down the way lock
    for (int unsigned i = 0; i < Handovers; i++) begin
      if (handover[i].link.valid && !handover[i].link.holder.wb) begin
        wake_d[handover[i].link.holder.id]   = 1'b1;
        parked_d[handover[i].link.holder.id] = 1'b0;
        if (handover[i].way.valid) begin
          if (handover[i].link.in_b) begin
            way_b_d[handover[i].link.holder.id] = handover[i].way;
          end else begin
            way_a_d[handover[i].link.holder.id]  = handover[i].way;
            handed_d[handover[i].link.holder.id] = 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= '0;
      a_next_q <= '0;
      b_valid_q <= '0;
      b_next_q <= '0;
      way_a_q <= '0;
      way_b_q <= '0;
      set_q <= '0;
      parked_q <= '0;
      wait_q <= '0;
      handed_q <= '0;
      wait_way_q <= '0;
      way_next_q <= '0;
      wb_valid_q <= '0;
      wb_next_q <= '0;
      wake_q <= '0;
    end else begin
      a_valid_q <= a_valid_d;
      a_next_q <= a_next_d;
      b_valid_q <= b_valid_d;
      b_next_q <= b_next_d;
      way_a_q <= way_a_d;
      way_b_q <= way_b_d;
      set_q <= set_d;
      parked_q <= parked_d;
      wait_q <= wait_d;
      handed_q <= handed_d;
      wait_way_q <= wait_way_d;
      way_next_q <= way_next_d;
      wb_valid_q <= wb_valid_d;
      wb_next_q <= wb_next_d;
      wake_q <= wake_d;
    end
  end

  // Lines are read only behind their valid bits. The sets are reset because
  // the way mask compares them before it looks at the way locks.
  always_ff @(posedge clk_i) begin
    a_line_q  <= a_line_d;
    b_line_q  <= b_line_d;
    wb_line_q <= wb_line_d;
  end

  assign wake_o = wake_q;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  `SMN_ASSERT_KNOWN(ReleaseValidKnown, release_valid_i)
  `SMN_ASSERT_VALID_KNOWN(ReleaseKnown, release_valid_i, release_i)
  `SMN_ASSERT_KNOWN(WbLockValidKnown, wb_lock_valid_i)
  `SMN_ASSERT_VALID_KNOWN(WbLockKnown, wb_lock_valid_i, {wb_lock_id_i, wb_lock_line_i})
  `SMN_ASSERT_KNOWN(WbReleaseValidKnown, wb_release_valid_i)
  `SMN_ASSERT_VALID_KNOWN(WbReleaseKnown, wb_release_valid_i, wb_release_id_i)
  `SMN_ASSERT_KNOWN(WakeKnown, wake_o)

  `SMN_ASSERT(ReleaseTrackerInRange, release_valid_i |-> 32'(release_i.tracker) < TRACKERS)
  `SMN_ASSERT(WbLockInRange, wb_lock_valid_i |-> 32'(wb_lock_id_i) < WbEntries)
  `SMN_ASSERT(WbReleaseInRange, wb_release_valid_i |-> 32'(wb_release_id_i) < WbEntries)

  // Protocol of the tag pipe and the trackers
  `SMN_ASSERT(ParkedTrackerHasNoPass, result_pass |-> !parked_q[result_tracker])
  `SMN_ASSERT(ParkOnlyWithoutLineLock,
              result_park && !result_park_way |-> !a_valid_q[result_tracker])
  `SMN_ASSERT(QueueOnlyBehindWay,
              result_pass && own_way_next.valid |-> own_way_b.valid || own_way_a.valid)
  `SMN_ASSERT(
      QueuedWayKept,
      result_pass && own_way_next.valid && own_way_a.valid && takes_way |-> result_i.way == own_way_a.way)
  `SMN_ASSERT(
      ParkWayNotOnHeldWay,
      result_park && result_park_way |-> !(own_way_b.valid && own_way_b.way == result_i.way))
  `SMN_ASSERT(KeptLineNotBehindEntry,
              release_pass.line_valid |-> !(leave_a_next.valid && leave_a_next.holder.wb))
  `SMN_ASSERT(PassNotFromLeavingTracker, result_pass |-> !leaving_tracker[result_tracker])
  `SMN_ASSERT(WbLockWithEviction, wb_lock_valid_i |-> done && result_i.victim_wb)
  `SMN_ASSERT(WbLockEntryFree,
              wb_lock_valid_i |-> !wb_valid_q[wb_lock_id_i] || leaving_wb[wb_lock_id_i])
  `SMN_ASSERT(WbReleaseOfLockedEntry, wb_release_q |-> wb_valid_q[wb_release_id_q])
  `SMN_ASSERT(ReleaseOfActiveTracker, release_q |-> !parked_q[release_data_q.tracker])
  `SMN_ASSERT(WakeOnlyParked, (wake_d & ~parked_q) == '0)
  `SMN_ASSERT(
      NoLookupAfterEviction,
      result_pass |-> !(b_next_q[result_tracker].valid && b_next_q[result_tracker].holder.wb))

  `SMN_COVER(CoverWbSplice, wb_release_q && (|wb_pred_a || |wb_pred_b))
  `SMN_COVER(CoverMoveB, moves_b && handover[3].link.valid)
  `SMN_COVER(CoverKeepB, keeps_b)
  `SMN_COVER(CoverAdoptB, adopts_b && own_b_next.valid)
  `SMN_COVER(CoverWayHandedDown, handover[0].link.valid && handover[0].way.valid)
  `SMN_COVER(CoverHandedWayKept, release_q && !release_data_q.keep_way && keep_way)
  `SMN_COVER(CoverWayQueueOnRelease, release_pass.valid && release_pass.line_valid)
  `SMN_COVER(CoverWayQueueAtT5, result_pass_on.valid)

  // Whole-table invariants
`ifndef SYNTHESIS
  smn_lock_chain_check #(
      .SETS    (SETS),
      .TRACKERS(TRACKERS)
  ) u_chain_check (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .a_valid_i (a_valid_q),
      .a_line_i  (a_line_q),
      .a_next_i  (a_next_q),
      .b_valid_i (b_valid_q),
      .b_line_i  (b_line_q),
      .b_next_i  (b_next_q),
      .wb_valid_i(wb_valid_q),
      .wb_line_i (wb_line_q),
      .wb_next_i (wb_next_q),
      .set_i     (set_q),
      .way_a_i   (way_a_q),
      .way_b_i   (way_b_q),
      .wait_i    (wait_q),
      .wait_way_i(wait_way_q),
      .way_next_i(way_next_q),
      .parked_i  (parked_q)
  );

  logic wb_lock_of_victim;
  assign wb_lock_of_victim = result_i.victim_wb_id == wb_lock_id_i &&
                             result_i.victim_line == wb_lock_line_i;

  `SMN_ASSERT(WbLockOfVictim, wb_lock_valid_i |-> wb_lock_of_victim)
`endif

endmodule
