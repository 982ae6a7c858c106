// Lock table testbench: directed alignments and random traffic, checked every
// cycle against a model that keeps each line's holders as a queue

`timescale 1ns / 1ps

module tb_lock_table;
  import smn_pkg::*;
  import smn_slice_pkg::*;

  localparam int unsigned TRACKERS = 48;
  localparam int unsigned SETS = 256;
  localparam int unsigned Stages = 5;
  localparam int unsigned NumSets = 4;
  localparam int unsigned NumWays = 4;
  localparam int unsigned KeyB = 64;
  localparam int unsigned KeyWb = 128;
  localparam int unsigned DrainLimit = 20000;

  // Sets and ways the tests use, spread over the index bits
  localparam int unsigned SetNumber[NumSets] = '{5, 133, 70, 250};
  localparam int unsigned WayNumber[NumWays] = '{1, 6, 11, 15};

  // ---------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------

  logic                          clk;
  logic                          rst_n;
  logic                          query_valid;
  lock_query_t                   query;
  lock_answer_t                  answer;
  lookup_result_t                result;
  logic                          replay;
  logic                          wb_lock_valid;
  wb_id_t                        wb_lock_id;
  line_addr_t                    wb_lock_line;
  logic                          release_valid;
  lock_release_t                 release_data;
  logic                          wb_release_valid;
  wb_id_t                        wb_release_id;
  logic           [TRACKERS-1:0] wake;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  smn_lock_table #(
      .SETS    (SETS),
      .TRACKERS(TRACKERS)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .query_valid_i     (query_valid),
      .query_i           (query),
      .answer_o          (answer),
      .result_i          (result),
      .replay_o          (replay),
      .wb_lock_valid_i   (wb_lock_valid),
      .wb_lock_id_i      (wb_lock_id),
      .wb_lock_line_i    (wb_lock_line),
      .release_valid_i   (release_valid),
      .release_i         (release_data),
      .wb_release_valid_i(wb_release_valid),
      .wb_release_id_i   (wb_release_id),
      .wake_o            (wake)
  );

  // ---------------------------------------------------------------------
  // Writeback buffer, used by the tests that take their entries from it as
  // the tag pipe does: the entry offered in T5's cycle, releases on a drop
  // or on B
  // ---------------------------------------------------------------------

  logic                 buffer_mode;
  logic                 buffer_free;
  wb_id_t               buffer_alloc_id;
  logic                 buffer_alloc_valid;
  wb_alloc_t            buffer_alloc;
  logic           [1:0] buffer_data_valid;
  wb_data_t       [1:0] buffer_data;
  logic                 buffer_data_ready;
  logic                 buffer_commit_valid;
  wb_id_t               buffer_commit_id;
  logic                 buffer_drop;
  logic                 buffer_done_valid;
  wb_done_t             buffer_done;
  logic                 buffer_release_valid;
  wb_id_t               buffer_release_id;
  logic                 buffer_linebuf_valid;
  linebuf_write_t       buffer_linebuf;
  logic                 buffer_read_ready;
  logic                 buffer_read_done_valid;
  mem_read_done_t       buffer_read_done;
  logic                 axi_awvalid;
  logic                 axi_awready;
  axi_ax_t              axi_aw;
  logic                 axi_wvalid;
  logic                 axi_wready;
  axi_w_t               axi_w;
  logic                 axi_bvalid;
  logic                 axi_bready;
  axi_b_t               axi_b;
  logic                 axi_arvalid;
  axi_ax_t              axi_ar;
  logic                 axi_rready;
  error_event_t         buffer_error;

  smn_wb_axi #(
      .TRACKERS(TRACKERS)
  ) buffer (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .free_o               (buffer_free),
      .alloc_id_o           (buffer_alloc_id),
      .alloc_valid_i        (buffer_alloc_valid),
      .alloc_i              (buffer_alloc),
      .wb_data_valid_i      (buffer_data_valid),
      .wb_data_i            (buffer_data),
      .wb_data_ready_o      (buffer_data_ready),
      .wb_claim_valid_i     (1'b0),
      .wb_claim_id_i        ('0),
      .wb_commit_valid_i    (buffer_commit_valid),
      .wb_commit_id_i       (buffer_commit_id),
      .wb_drop_i            (buffer_drop),
      .wb_done_valid_o      (buffer_done_valid),
      .wb_done_o            (buffer_done),
      .wb_release_valid_o   (buffer_release_valid),
      .wb_release_id_o      (buffer_release_id),
      .mem_read_valid_i     (1'b0),
      .mem_read_i           ('0),
      .mem_read_ready_o     (buffer_read_ready),
      .linebuf_write_valid_o(buffer_linebuf_valid),
      .linebuf_write_o      (buffer_linebuf),
      .linebuf_write_ready_i(1'b1),
      .mem_read_done_valid_o(buffer_read_done_valid),
      .mem_read_done_o      (buffer_read_done),
      .m_axi_awvalid_o      (axi_awvalid),
      .m_axi_awready_i      (axi_awready),
      .m_axi_aw_o           (axi_aw),
      .m_axi_wvalid_o       (axi_wvalid),
      .m_axi_wready_i       (axi_wready),
      .m_axi_w_o            (axi_w),
      .m_axi_bvalid_i       (axi_bvalid),
      .m_axi_bready_o       (axi_bready),
      .m_axi_b_i            (axi_b),
      .m_axi_arvalid_o      (axi_arvalid),
      .m_axi_arready_i      (1'b1),
      .m_axi_ar_o           (axi_ar),
      .m_axi_rvalid_i       (1'b0),
      .m_axi_rready_o       (axi_rready),
      .m_axi_r_i            ('0),
      .error_event_o        (buffer_error)
  );

  // ---------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------

  int unsigned errors;
  int unsigned test_errors;
  int unsigned tests_passed;
  int unsigned tests_failed;
  longint unsigned cycle_count;

  function automatic void fail(string what);
    errors++;
    test_errors++;
    if (test_errors <= 10) begin
      $display("ERROR cycle %0d: %s", cycle_count, what);
    end
  endfunction

  // ---------------------------------------------------------------------
  // Model: each locked line is a queue of holder keys, head first. A key is
  // a tracker's slot A (t), its slot B (KeyB + t) or a writeback entry
  // (KeyWb + w).
  // ---------------------------------------------------------------------

  int                           m_chain         [line_addr_t] [$];
  logic                         m_a_valid       [   TRACKERS];
  line_addr_t                   m_a_line        [   TRACKERS];
  logic                         m_b_valid       [   TRACKERS];
  line_addr_t                   m_b_line        [   TRACKERS];
  logic                         m_way_a_valid   [   TRACKERS];
  way_t                         m_way_a         [   TRACKERS];
  logic                         m_way_b_valid   [   TRACKERS];
  way_t                         m_way_b         [   TRACKERS];
  int unsigned                  m_set           [   TRACKERS];
  logic                         m_parked        [   TRACKERS];
  logic                         m_wait          [   TRACKERS];
  logic                         m_handed        [   TRACKERS];
  int                           m_wayq          [int]         [$];
  logic                         m_wb_valid      [  WbEntries];
  line_addr_t                   m_wb_line       [  WbEntries];
  logic                         m_rel_pending;
  lock_release_t                m_rel;
  logic                         m_wbrel_pending;
  wb_id_t                       m_wbrel;
  lock_answer_t                 m_answer;
  logic          [TRACKERS-1:0] m_wake;

  function automatic void m_reset();
    m_chain.delete();
    for (int t = 0; t < TRACKERS; t++) begin
      m_a_valid[t] = 0;
      m_b_valid[t] = 0;
      m_way_a_valid[t] = 0;
      m_way_b_valid[t] = 0;
      m_parked[t] = 0;
      m_wait[t] = 0;
      m_handed[t] = 0;
      m_set[t] = 0;
    end
    m_wayq.delete();
    for (int w = 0; w < WbEntries; w++) begin
      m_wb_valid[w] = 0;
    end
    m_rel_pending = 0;
    m_wbrel_pending = 0;
    m_answer = '0;
    m_wake = '0;
  endfunction

  function automatic holder_t key_holder(int key);
    holder_t holder;
    holder.wb = key >= KeyWb;
    holder.id = tracker_id_t'(key % KeyB);
    return holder;
  endfunction

  function automatic int key_tracker(int key);
    return (key < KeyWb) ? key % KeyB : -1;
  endfunction

  function automatic int key_pos(line_addr_t line, int key);
    if (!m_chain.exists(line)) return -1;
    for (int i = 0; i < m_chain[line].size(); i++) begin
      if (m_chain[line][i] == key) return i;
    end
    return -1;
  endfunction

  function automatic void m_wake_tracker(int t);
    if (!m_parked[t]) begin
      fail($sformatf("model: tracker %0d woken while not parked", t));
    end
    m_parked[t] = 0;
    m_wake[t]   = 1'b1;
  endfunction

  // A holder lets go of a line; its successor, if it becomes the head, is
  // woken and takes the way lock if one is handed down
  function automatic void m_leave(line_addr_t line, int key, logic give_way, way_t way);
    int pos;
    int next;
    pos = key_pos(line, key);
    if (pos < 0) begin
      fail($sformatf("model: key %0d leaves line %h it does not hold", key, line));
      return;
    end
    if (pos == 0) begin
      m_chain[line].delete(0);
      if (m_chain[line].size() > 0 && m_chain[line][0] < KeyWb) begin
        next = m_chain[line][0];
        m_wake_tracker(key_tracker(next));
        if (give_way) begin
          if (next >= KeyB) begin
            m_way_b_valid[next-KeyB] = 1;
            m_way_b[next-KeyB] = way;
          end else begin
            m_way_a_valid[next] = 1;
            m_handed[next] = 1;
            m_way_a[next] = way;
          end
        end
      end
    end else begin
      if (key < KeyWb) begin
        fail($sformatf("model: tracker key %0d leaves line %h from place %0d", key, line, pos));
      end
      m_chain[line].delete(pos);
    end
    if (m_chain[line].size() == 0) begin
      m_chain.delete(line);
    end
  endfunction

  function automatic int way_key(int set, way_t way);
    return set * 16 + int'(way);
  endfunction

  // The head of a way's queue takes the way and, when the line in it stays,
  // that line's lock in front of the line's other waiters
  function automatic void m_pass_way(int set, way_t way, logic with_line, line_addr_t line,
                                     int key);
    int c;
    int pos;
    c = m_wayq[way_key(set, way)].pop_front();
    if (m_wayq[way_key(set, way)].size() == 0) m_wayq.delete(way_key(set, way));
    m_wake_tracker(c);
    m_wait[c] = 0;
    m_way_b_valid[c] = 1;
    m_way_b[c] = way;
    if (with_line) begin
      pos = key_pos(line, key);
      if (pos != 0) fail($sformatf("model: key %0d passes line %h from place %0d", key, line, pos));
      else m_chain[line][0] = KeyB + c;
      m_b_valid[c] = 1;
      m_b_line[c]  = line;
    end
  endfunction

  function automatic logic m_way_queued(int set, way_t way);
    return m_wayq.exists(way_key(set, way)) && m_wayq[way_key(set, way)].size() != 0;
  endfunction

  function automatic void m_push(line_addr_t line, int key, logic must_be_free);
    if (must_be_free && m_chain.exists(line) && m_chain[line].size() != 0) begin
      fail($sformatf("model: key %0d installs on line %h that is already held", key, line));
    end
    m_chain[line].push_back(key);
  endfunction

  function automatic lock_answer_t m_lookup(lock_query_t q);
    lock_answer_t ans;
    int t;
    int last;
    ans = '0;
    t   = int'(q.tracker);
    if (!(m_a_valid[t] && m_a_line[t] == q.line_addr) && m_chain.exists(q.line_addr)) begin
      last = m_chain[q.line_addr][$];
      ans.line_locked = 1'b1;
      ans.tail = key_holder(last);
    end
    for (int u = 0; u < TRACKERS; u++) begin
      if (u != t && m_set[u] == q.set) begin
        if (m_way_a_valid[u]) ans.way_locked[m_way_a[u]] = 1'b1;
        if (m_way_b_valid[u]) ans.way_locked[m_way_b[u]] = 1'b1;
      end
    end
    return ans;
  endfunction

  // One cycle of the model: returns the expected replay of this cycle and
  // leaves the expected registered outputs of the next cycle in m_answer and
  // m_wake
  function automatic logic m_step(logic qv, lock_query_t q, lookup_result_t r, logic wblv,
                                  wb_id_t wblid, line_addr_t wblline, logic relv,
                                  lock_release_t rel, logic wbrelv, wb_id_t wbrel);
    logic pass, park, park_way, linked, replayed, done, takes_way, evicts, keeps_b, moves_b;
    logic settles, keeps_way_b, leaves_way_b, adopts_b;
    int t, last, leaving_t, leaving_w, pos;
    line_addr_t old_b;
    way_t old_way_b;
    logic old_way_b_valid;

    m_wake = '0;
    if (qv) begin
      m_answer = m_lookup(q);
    end

    leaving_t = m_rel_pending ? int'(m_rel.tracker) : -1;
    leaving_w = m_wbrel_pending ? int'(m_wbrel) : -1;

    // T5 check against the table as it stands, leaving holders gone
    t = int'(r.tracker);
    pass = r.valid && (r.kind == PassLookup || r.kind == PassMaint);
    park = pass && (r.outcome == OutcomePark || r.outcome == OutcomeParkWay);
    park_way = r.outcome == OutcomeParkWay;
    linked = 0;
    if (park && park_way) begin
      // Behind the last waiter of the way, or its holder when nobody waits
      if (m_way_queued(int'(r.set), r.way)) begin
        linked = 1;
      end else begin
        for (int u = 0; u < TRACKERS; u++) begin
          if (u != t && u != leaving_t && m_set[u] == int'(r.set) &&
              (m_way_a_valid[u] && m_way_a[u] == r.way ||
               m_way_b_valid[u] && m_way_b[u] == r.way)) begin
            linked = 1;
          end
        end
      end
    end else if (park && m_chain.exists(r.park_line)) begin
      last   = m_chain[r.park_line][$];
      linked = 1;
      if (last >= KeyWb && int'(last - KeyWb) == leaving_w) linked = 0;
      if (last < KeyWb && key_tracker(last) == leaving_t) linked = 0;
      if (last < KeyWb && key_tracker(last) == t) linked = 0;
      if (!park_way && key_holder(last) != r.park_holder) linked = 0;
    end
    replayed = park && !linked;

    // Tracker release
    if (m_rel_pending) begin
      if (m_parked[leaving_t]) fail($sformatf("model: parked tracker %0d released", leaving_t));
      if (m_way_a_valid[leaving_t] && m_way_queued(m_set[leaving_t], m_way_a[leaving_t])) begin
        if (m_a_valid[leaving_t] && (m_rel.keep_way || m_handed[leaving_t])) begin
          m_pass_way(m_set[leaving_t], m_way_a[leaving_t], 1, m_a_line[leaving_t], leaving_t);
          m_a_valid[leaving_t] = 0;
        end else begin
          m_pass_way(m_set[leaving_t], m_way_a[leaving_t], 0, '0, 0);
          m_way_a_valid[leaving_t] = 0;
        end
      end
      if (m_a_valid[leaving_t]) begin
        m_leave(m_a_line[leaving_t], leaving_t,
                (m_rel.keep_way || m_handed[leaving_t]) && m_way_a_valid[leaving_t],
                m_way_a[leaving_t]);
      end
      if (m_b_valid[leaving_t]) begin
        m_leave(m_b_line[leaving_t], KeyB + leaving_t, m_way_b_valid[leaving_t],
                m_way_b[leaving_t]);
      end
      m_a_valid[leaving_t] = 0;
      m_b_valid[leaving_t] = 0;
      m_way_a_valid[leaving_t] = 0;
      m_way_b_valid[leaving_t] = 0;
      m_handed[leaving_t] = 0;
    end

    // Writeback release
    if (m_wbrel_pending) begin
      if (!m_wb_valid[leaving_w]) begin
        fail($sformatf("model: writeback entry %0d released while free", leaving_w));
      end else begin
        m_leave(m_wb_line[leaving_w], KeyWb + leaving_w, 0, '0);
      end
      m_wb_valid[leaving_w] = 0;
    end

    // T5 result
    done = pass && r.outcome == OutcomeDone;
    takes_way = done && (r.hit || r.action.allocate);
    evicts = done && r.action.allocate && r.victim_valid;
    keeps_b = pass && m_b_valid[t] && evicts && m_b_line[t] == r.victim_line;
    settles = done || (pass && r.outcome == OutcomeError) || (linked && park_way);
    adopts_b = takes_way && r.hit && !m_a_valid[t] && m_b_valid[t] && m_b_line[t] == r.line_addr;
    moves_b = pass && m_b_valid[t] && !keeps_b && !adopts_b && settles;
    keeps_way_b = pass && m_way_b_valid[t] && takes_way && r.way == m_way_b[t];
    leaves_way_b = pass && m_way_b_valid[t] && !keeps_way_b && settles;
    if (pass && (takes_way || linked)) begin
      m_set[t] = r.set;
    end
    // A way flush that hits the line it was handed with its way keeps that
    // line's place and waiters, now in slot A
    if (adopts_b) begin
      pos = key_pos(r.line_addr, KeyB + t);
      if (pos != 0)
        fail($sformatf("model: key %0d adopts line %h from place %0d", KeyB + t, r.line_addr, pos));
      else m_chain[r.line_addr][0] = t;
      m_a_valid[t] = 1;
      m_a_line[t]  = r.line_addr;
      m_b_valid[t] = 0;
    end
    if (pass && (takes_way || (linked && (!park_way || r.kind == PassLookup)))) begin
      if (!m_a_valid[t]) begin
        m_a_valid[t] = 1;
        m_a_line[t]  = r.line_addr;
        m_push(r.line_addr, t, !(linked && !park_way));
      end
    end
    if (takes_way) begin
      m_handed[t] = 0;
      m_way_a_valid[t] = 1;
      m_way_a[t] = r.way;
    end
    if (leaves_way_b && m_way_queued(m_set[t], m_way_b[t])) begin
      m_pass_way(m_set[t], m_way_b[t], moves_b, m_b_line[t], KeyB + t);
      m_way_b_valid[t] = 0;
      if (moves_b) m_b_valid[t] = 0;
    end
    if (moves_b && m_b_valid[t]) begin
      old_b = m_b_line[t];
      old_way_b = m_way_b[t];
      old_way_b_valid = m_way_b_valid[t];
      m_b_valid[t] = 0;
      m_way_b_valid[t] = 0;
      m_leave(old_b, KeyB + t, old_way_b_valid, old_way_b);
    end
    if (keeps_b || keeps_way_b || leaves_way_b) begin
      m_way_b_valid[t] = 0;
    end
    if (evicts && !keeps_b) begin
      m_b_valid[t] = 1;
      m_b_line[t]  = r.victim_line;
      m_push(r.victim_line, KeyB + t, 1);
    end
    if (linked) begin
      m_parked[t] = 1;
      if (park_way) begin
        m_wait[t] = 1;
        m_wayq[way_key(int'(r.set), r.way)].push_back(t);
      end
    end
    // An entry may be taken again from the cycle after its release reached
    // the table, when that release is applied
    if (wblv) begin
      if (m_wb_valid[wblid]) begin
        fail($sformatf("writeback entry %0d taken before its release reached the table", wblid));
        m_leave(m_wb_line[wblid], KeyWb + int'(wblid), 0, '0);
      end
      m_wb_valid[wblid] = 1;
      m_wb_line[wblid]  = wblline;
      if (m_b_valid[t] && m_b_line[t] == wblline) begin
        pos = key_pos(wblline, KeyB + t);
        m_chain[wblline].insert(pos + 1, KeyWb + int'(wblid));
      end else if (m_a_valid[t] && m_a_line[t] == wblline) begin
        pos = key_pos(wblline, t);
        m_chain[wblline].insert(pos + 1, KeyWb + int'(wblid));
      end else begin
        m_push(wblline, KeyWb + int'(wblid), 1);
      end
    end

    m_rel_pending = relv;
    m_rel = rel;
    m_wbrel_pending = wbrelv;
    m_wbrel = wbrel;
    return replayed;
  endfunction

  // ---------------------------------------------------------------------
  // Slice around the table: a pipeline of passes, a tag-pipe stand-in with
  // a small cache, trackers and writeback entries
  // ---------------------------------------------------------------------

  typedef struct {
    logic         valid;
    int           tracker;
    pass_kind_e   kind;
    line_addr_t   line;
    int           set_slot;
    lock_answer_t answer;
    outcome_e     outcome;
    logic         hit;
    logic         allocate;
    int           way_slot;
    logic         victim_valid;
    line_addr_t   victim_line;
    logic         victim_wb;
    int           wb_id;
    holder_t      park_holder;
    line_addr_t   park_line;
  } pass_rec_t;

  typedef enum int {
    TrIdle,
    TrPending,
    TrPipe,
    TrParked,
    TrActive,
    TrLeaving
  } tr_state_e;

  typedef struct {
    int   tracker;
    logic keep_way;
  } release_req_t;

  typedef struct {
    int   id;
    logic drop;
  } commit_req_t;

  pass_rec_t                   stage           [ 1:Stages];
  tr_state_e                   tr_state        [ TRACKERS];
  line_addr_t                  tr_line         [ TRACKERS];
  int                          tr_set          [ TRACKERS];
  pass_kind_e                  tr_kind         [ TRACKERS];
  logic                        tr_flush        [ TRACKERS];
  logic                        tr_scrub        [ TRACKERS];
  int                          scrub_slot      [ TRACKERS];
  logic                        tr_has_way      [ TRACKERS];
  int                          tr_way          [ TRACKERS];
  int                          tr_hold         [ TRACKERS];
  logic                        tr_completed    [ TRACKERS];
  int unsigned                 tr_wakes        [ TRACKERS];
  int unsigned                 tr_replays      [ TRACKERS];
  int unsigned                 tr_parks        [ TRACKERS];
  int unsigned                 tr_dones        [ TRACKERS];
  longint                      tr_wake_cycle   [ TRACKERS];
  int                          pending         [        $];
  release_req_t                release_queue   [        $];
  int                          wb_release_queue[        $];
  int                          wake_order      [        $];
  logic                        c_valid         [  NumSets] [NumWays];
  line_addr_t                  c_line          [  NumSets] [NumWays];
  logic                        c_dirty         [  NumSets] [NumWays];
  logic                        wb_busy         [WbEntries];
  int                          wb_timer        [WbEntries];
  commit_req_t                 commit_queue    [        $];
  wb_data_t                    beat_queue      [        $];
  int                          aw_order        [        $];
  int                          b_queue         [        $];
  logic                        written         [WbEntries];
  int                          b_delay         [WbEntries];
  int                          taken_entry     [ TRACKERS];
  int                          force_victim    [ TRACKERS];
  int                          force_park      [ TRACKERS];
  int                          only_way        [ TRACKERS];
  logic                        force_error     [ TRACKERS];
  logic                        random_mode;
  int unsigned                 seen               [string];
  logic                        trace;
  int unsigned                 random_trackers;
  logic                        expect_valid;
  logic                        expect_answer;
  lock_answer_t                exp_answer;
  logic         [TRACKERS-1:0] exp_wake;

  function automatic line_addr_t line_of(int set_slot, int index);
    return line_addr_t'({8'(index * 73 + 1), 24'h5A3C96, 8'(set_slot)});
  endfunction

  function automatic int stage_of(int t);
    for (int k = 1; k <= Stages; k++) begin
      if (stage[k].valid && stage[k].tracker == t) return k;
    end
    return 0;
  endfunction

  function automatic void clear_slice();
    for (int k = 1; k <= Stages; k++) begin
      stage[k] = '{valid: 0, kind: PassLookup, outcome: OutcomeDone, default: 0};
    end
    for (int t = 0; t < TRACKERS; t++) begin
      tr_state[t] = TrIdle;
      tr_has_way[t] = 0;
      tr_flush[t] = 0;
      tr_scrub[t] = 0;
      scrub_slot[t] = 0;
      tr_completed[t] = 0;
      tr_wakes[t] = 0;
      tr_replays[t] = 0;
      tr_parks[t] = 0;
      tr_dones[t] = 0;
      tr_wake_cycle[t] = -1;
      force_victim[t] = -1;
      force_error[t] = 0;
      force_park[t] = -1;
      only_way[t] = -1;
      taken_entry[t] = -1;
    end
    for (int s = 0; s < NumSets; s++) begin
      for (int w = 0; w < NumWays; w++) begin
        c_valid[s][w] = 0;
        c_dirty[s][w] = 0;
      end
    end
    for (int w = 0; w < WbEntries; w++) begin
      wb_busy[w]  = 0;
      wb_timer[w] = -1;
      written[w]  = 0;
      b_delay[w]  = -1;
    end
    pending.delete();
    release_queue.delete();
    wb_release_queue.delete();
    commit_queue.delete();
    beat_queue.delete();
    aw_order.delete();
    b_queue.delete();
    wake_order.delete();
    expect_valid  = 0;
    expect_answer = 0;
  endfunction

  function automatic void drive_idle();
    query_valid = 0;
    query = '0;
    result = '0;
    wb_lock_valid = 0;
    wb_lock_id = '0;
    wb_lock_line = '0;
    release_valid = 0;
    release_data = '0;
    wb_release_valid = 0;
    wb_release_id = '0;
    buffer_alloc_valid = 0;
    buffer_alloc = '0;
    buffer_data_valid = '0;
    buffer_data = '0;
    buffer_commit_valid = 0;
    buffer_commit_id = '0;
    buffer_drop = 0;
    axi_awready = 1;
    axi_wready = 1;
    axi_bvalid = 0;
    axi_b = '0;
  endfunction

  function automatic int free_wb();
    int pick;
    int start;
    pick  = -1;
    start = random_mode ? int'($urandom_range(WbEntries - 1)) : 0;
    for (int i = 0; i < WbEntries; i++) begin
      if (!wb_busy[(start+i)%WbEntries]) begin
        pick = (start + i) % WbEntries;
        break;
      end
    end
    return pick;
  endfunction

  // Both beats of an entry's line, on the snoop data port
  function automatic void fill_entry(int w);
    for (int beat = 0; beat < 2; beat++) begin
      beat_queue.push_back('{wb_id: wb_id_t'(w), beat: 1'(beat), data: beat_t'({w, beat})});
    end
  endfunction

  // Tag-pipe stand-in: the outcome at T4 from the T3 answer and the cache
  function automatic void decide(ref pass_rec_t p);
    int t;
    int choice;
    int candidates[$];
    t = p.tracker;
    p.hit = 0;
    p.allocate = 0;
    p.victim_valid = 0;
    p.victim_wb = 0;
    p.outcome = OutcomeDone;
    if (p.kind == PassComplete) return;

    // A scrub step ignores line locks, skips a locked or invalid way, and
    // otherwise holds the way with the line in it
    if (tr_scrub[t]) begin
      p.way_slot = scrub_slot[t];
      if (c_valid[p.set_slot][scrub_slot[t]] && !p.answer.way_locked[WayNumber[scrub_slot[t]]]) begin
        p.hit  = 1;
        p.line = c_line[p.set_slot][scrub_slot[t]];
      end
      return;
    end

    // A flush of one way waits behind that way's line while the way is locked,
    // and otherwise holds a valid way with the line in it like a hit
    if (tr_flush[t]) begin
      p.way_slot = force_park[t];
      if (p.answer.way_locked[WayNumber[force_park[t]]]) begin
        p.outcome = OutcomeParkWay;
        p.park_line = c_line[p.set_slot][force_park[t]];
        p.park_holder = '0;
      end else if (c_valid[p.set_slot][force_park[t]]) begin
        p.hit  = 1;
        p.line = c_line[p.set_slot][force_park[t]];
      end
      return;
    end

    if (p.answer.line_locked) begin
      p.outcome = OutcomePark;
      p.park_holder = p.answer.tail;
      p.park_line = p.line;
      return;
    end

    // A request refused with an error, also one whose line is cached
    if (p.kind == PassLookup && (force_error[t] || random_mode && $urandom_range(99) < 2)) begin
      p.outcome = OutcomeError;
      return;
    end

    for (int w = 0; w < NumWays; w++) begin
      if (c_valid[p.set_slot][w] && c_line[p.set_slot][w] == p.line) begin
        p.hit = 1;
        p.way_slot = w;
        return;
      end
    end

    if (p.kind == PassMaint) return;
    if (random_mode && $urandom_range(99) < 3) begin
      p.outcome = OutcomeError;
      return;
    end
    if (random_mode && $urandom_range(99) < 5) begin
      return;
    end

    // A miss limited to one way, as with a way mask of one bit
    if (only_way[t] >= 0) begin
      choice = only_way[t];
      if (p.answer.way_locked[WayNumber[choice]]) begin
        p.outcome = OutcomeParkWay;
        p.way_slot = choice;
        p.park_line = c_line[p.set_slot][choice];
        p.park_holder = '0;
      end else begin
        p.allocate = 1;
        p.way_slot = choice;
        p.victim_valid = c_valid[p.set_slot][choice];
        p.victim_line = c_line[p.set_slot][choice];
      end
      return;
    end

    // Invalid ways first, then valid ones, locked ways never
    for (int w = 0; w < NumWays; w++) begin
      if (!c_valid[p.set_slot][w] && !p.answer.way_locked[WayNumber[w]]) begin
        p.allocate = 1;
        p.way_slot = w;
        return;
      end
    end
    for (int w = 0; w < NumWays; w++) begin
      if (!p.answer.way_locked[WayNumber[w]]) candidates.push_back(w);
    end
    if (candidates.size() != 0) begin
      choice = candidates[0];
      if (random_mode) choice = candidates[$urandom_range(candidates.size()-1)];
      for (int i = 0; i < candidates.size(); i++) begin
        if (candidates[i] == force_victim[t]) choice = force_victim[t];
      end
      p.allocate = 1;
      p.way_slot = choice;
      p.victim_valid = 1;
      p.victim_line = c_line[p.set_slot][choice];
      if (c_dirty[p.set_slot][choice] && buffer_mode) begin
        // The entry offered in T5's cycle is taken then
        p.victim_wb = 1;
        p.wb_id = -1;
      end else if (c_dirty[p.set_slot][choice]) begin
        p.wb_id = free_wb();
        if (p.wb_id < 0) begin
          p.outcome = OutcomeReplay;
          p.allocate = 0;
          p.victim_valid = 0;
          return;
        end
        p.victim_wb = 1;
        wb_busy[p.wb_id] = 1;
        wb_timer[p.wb_id] = -1;
      end
      return;
    end

    // Every way locked: wait behind the line the order would choose
    choice = random_mode ? int'($urandom_range(NumWays - 1)) : 0;
    if (force_park[t] >= 0) choice = force_park[t];
    p.outcome = OutcomeParkWay;
    p.way_slot = choice;
    p.park_line = c_line[p.set_slot][choice];
    p.park_holder = '0;
  endfunction

  function automatic lookup_result_t result_of(pass_rec_t p);
    lookup_result_t r;
    r = '0;
    r.valid = p.valid;
    r.kind = p.kind;
    r.tracker = tracker_id_t'(p.tracker);
    r.line_addr = p.line;
    r.set = set_t'(SetNumber[p.set_slot]);
    r.outcome = p.outcome;
    r.hit = p.hit;
    r.way = way_t'(WayNumber[p.way_slot]);
    r.action.allocate = p.allocate;
    r.victim_valid = p.victim_valid;
    r.victim_line = p.victim_line;
    r.victim_wb = p.victim_wb;
    r.victim_wb_id = wb_id_t'(p.wb_id);
    r.park_holder = p.park_holder;
    r.park_line = p.park_line;
    return r;
  endfunction

  // T5 seen by a tracker
  function automatic void finish_pass(pass_rec_t p, logic replayed);
    int t;
    t = p.tracker;
    if (p.kind == PassComplete) begin
      tr_state[t] = TrActive;
      tr_hold[t]  = random_mode ? int'($urandom_range(6)) : -1;
      return;
    end
    case (p.outcome)
      OutcomePark, OutcomeParkWay: begin
        if (replayed) begin
          tr_replays[t]++;
          tr_state[t] = TrPending;
          pending.push_back(t);
        end else begin
          tr_parks[t]++;
          tr_state[t] = TrParked;
        end
      end
      OutcomeReplay: begin
        tr_replays[t]++;
        tr_state[t] = TrPending;
        pending.push_back(t);
      end
      default: begin
        tr_dones[t]++;
        tr_state[t] = TrActive;
        tr_completed[t] = 0;
        tr_hold[t] = random_mode ? int'($urandom_range(40, 1)) : -1;
        if (p.outcome == OutcomeDone && (p.hit || p.allocate)) begin
          tr_has_way[t] = 1;
          tr_way[t] = p.way_slot;
        end
        if (p.outcome == OutcomeDone && p.allocate) begin
          c_valid[p.set_slot][p.way_slot] = 1;
          c_line[p.set_slot][p.way_slot]  = p.line;
          c_dirty[p.set_slot][p.way_slot] = random_mode ? 1'($urandom_range(1)) : 1'b0;
          if (p.victim_wb) begin
            wb_timer[p.wb_id] = random_mode ? int'($urandom_range(60, 2)) : -1;
          end
        end
      end
    endcase
  endfunction

  // Random traffic: new requests, completion passes and releases
  function automatic void random_events(logic allow_new);
    int t;
    int set_slot;
    if (allow_new && $urandom_range(99) < 60) begin
      t = int'($urandom_range(random_trackers - 1));
      if (tr_state[t] == TrIdle) begin
        set_slot = int'($urandom_range(NumSets - 1));
        tr_set[t] = set_slot;
        tr_line[t] = line_of(set_slot, int'($urandom_range(7)));
        tr_kind[t] = ($urandom_range(9) == 0) ? PassMaint : PassLookup;
        tr_scrub[t] = tr_kind[t] == PassMaint && $urandom_range(1) == 0;
        scrub_slot[t] = int'($urandom_range(NumWays - 1));
        if (tr_scrub[t]) tr_line[t] = '0;
        tr_flush[t]   = tr_kind[t] == PassMaint && !tr_scrub[t] && $urandom_range(1) == 0;
        force_park[t] = tr_flush[t] ? int'($urandom_range(NumWays - 1)) : -1;
        if (tr_flush[t]) tr_line[t] = '0;
        tr_has_way[t] = 0;
        tr_completed[t] = 0;
        tr_state[t] = TrPending;
        pending.push_back(t);
      end
    end
    for (int u = 0; u < TRACKERS; u++) begin
      if (tr_state[u] == TrActive && tr_hold[u] > 0) begin
        tr_hold[u]--;
      end else if (tr_state[u] == TrActive && tr_hold[u] == 0) begin
        if (!tr_completed[u] && !tr_scrub[u] && $urandom_range(3) == 0) begin
          tr_completed[u] = 1;
          tr_state[u] = TrPending;
          pending.push_back(u);
        end else begin
          tr_state[u] = TrLeaving;
          release_queue.push_back(
              '{tracker: u, keep_way: tr_has_way[u] && (tr_scrub[u] || $urandom_range(4) != 0)});
        end
      end
    end
    for (int w = 0; w < WbEntries; w++) begin
      if (wb_busy[w] && wb_timer[w] > 0) begin
        wb_timer[w]--;
        if (wb_timer[w] == 0 && !buffer_mode) begin
          wb_release_queue.push_back(w);
        end else if (wb_timer[w] == 0 && $urandom_range(3) == 0) begin
          commit_queue.push_back('{id: w, drop: 1'b1});
        end else if (wb_timer[w] == 0) begin
          fill_entry(w);
          commit_queue.push_back('{id: w, drop: 1'b0});
        end
      end
      if (b_delay[w] > 0) begin
        b_delay[w]--;
        if (b_delay[w] == 0) begin
          b_queue.push_back(w);
        end
      end
    end
  endfunction

  // Writeback buffer inputs of this cycle; its release goes to the table
  function automatic void drive_buffer();
    commit_req_t commit;
    if (commit_queue.size() != 0) begin
      commit = commit_queue.pop_front();
      buffer_commit_valid = 1;
      buffer_commit_id = wb_id_t'(commit.id);
      buffer_drop = commit.drop;
    end
    if (beat_queue.size() != 0) begin
      buffer_data_valid[1] = 1;
      buffer_data[1] = beat_queue.pop_front();
    end
    if (b_queue.size() != 0) begin
      axi_bvalid = 1;
      axi_b.id   = axi_id_t'(b_queue[0]);
    end
    if (random_mode) begin
      axi_awready = $urandom_range(3) != 0;
      axi_wready  = $urandom_range(3) != 0;
    end
    wb_release_valid = buffer_release_valid;
    wb_release_id = buffer_release_id;
    if (buffer_release_valid) begin
      wb_busy[buffer_release_id] = 0;
    end
  endfunction

  // Memory side: writes complete in AW order, B only after the last W
  function automatic void buffer_handshakes();
    int w;
    if (axi_awvalid && axi_awready) begin
      aw_order.push_back(int'(axi_aw.id));
    end
    if (axi_wvalid && axi_wready && axi_w.last) begin
      if (aw_order.size() == 0) begin
        fail("last W beat without an AW");
      end else begin
        w = aw_order.pop_front();
        written[w] = 1;
        if (random_mode) b_delay[w] = int'($urandom_range(30, 1));
      end
    end
    if (axi_bvalid && axi_bready) begin
      w = b_queue.pop_front();
      if (!written[w]) fail($sformatf("B for entry %0d before its write", w));
      written[w] = 0;
    end
  endfunction

  // ---------------------------------------------------------------------
  // One clock cycle
  // ---------------------------------------------------------------------

  task automatic cycle(logic allow_new = 1'b1);
    pass_rec_t    fresh;
    release_req_t rel;
    int           w;
    int           t;
    logic         set_busy;
    logic         expected_replay;

    // Registered outputs of this cycle
    if (expect_valid) begin
      if (wake !== exp_wake) begin
        fail($sformatf("wake %h, model %h", wake, exp_wake));
      end
      if (expect_answer && answer !== exp_answer) begin
        fail($sformatf("answer %p, model %p", answer, exp_answer));
      end
    end
    for (int u = 0; u < TRACKERS; u++) begin
      if (wake[u] === 1'b1) begin
        tr_wakes[u]++;
        tr_wake_cycle[u] = cycle_count;
        wake_order.push_back(u);
        if (tr_state[u] != TrParked) begin
          fail($sformatf("tracker %0d woken in state %s", u, tr_state[u].name()));
        end
        tr_state[u] = TrPending;
        pending.push_back(u);
      end
    end

    // Advance the pipeline and issue one pass into T1
    for (int k = Stages; k > 1; k--) begin
      stage[k] = stage[k-1];
    end
    stage[1].valid = 0;
    for (int i = 0; i < pending.size(); i++) begin
      t = pending[i];
      set_busy = 0;
      for (int k = 2; k <= Stages; k++) begin
        if (stage[k].valid && stage[k].set_slot == tr_set[t]) set_busy = 1;
      end
      if (!set_busy) begin
        fresh = '{valid: 1, kind: PassLookup, outcome: OutcomeDone, default: 0};
        fresh.tracker = t;
        fresh.kind = tr_completed[t] ? PassComplete : tr_kind[t];
        fresh.line = tr_line[t];
        fresh.set_slot = tr_set[t];
        stage[1] = fresh;
        tr_state[t] = TrPipe;
        pending.delete(i);
        break;
      end
    end
    if (random_mode) begin
      random_events(allow_new);
    end

    // Inputs of this cycle. An entry whose B is signalled now may be taken
    // again by the pass deciding in T4, so it is freed first.
    drive_idle();
    if (wb_release_queue.size() != 0) begin
      w = wb_release_queue.pop_front();
      wb_release_valid = 1;
      wb_release_id = wb_id_t'(w);
      wb_busy[w] = 0;
      wb_timer[w] = -1;
    end
    if (stage[3].valid) begin
      stage[3].answer = answer;
    end
    if (stage[4].valid) begin
      decide(stage[4]);
    end
    if (stage[2].valid) begin
      query_valid = 1;
      query.line_addr = stage[2].line;
      query.set = set_t'(SetNumber[stage[2].set_slot]);
      query.tracker = tracker_id_t'(stage[2].tracker);
    end
    if (buffer_mode && stage[5].valid && stage[5].kind != PassComplete &&
        stage[5].outcome == OutcomeDone && stage[5].victim_wb) begin
      if (buffer_free) begin
        stage[5].wb_id = int'(buffer_alloc_id);
        buffer_alloc_valid = 1;
        buffer_alloc.wb_id = buffer_alloc_id;
        buffer_alloc.line_addr = stage[5].victim_line;
        buffer_alloc.tracker = tracker_id_t'(stage[5].tracker);
        wb_busy[stage[5].wb_id] = 1;
        wb_timer[stage[5].wb_id] = -1;
        taken_entry[stage[5].tracker] = stage[5].wb_id;
      end else begin
        stage[5].outcome = OutcomeReplay;
        stage[5].allocate = 0;
        stage[5].victim_valid = 0;
        stage[5].victim_wb = 0;
      end
    end
    if (buffer_mode) begin
      drive_buffer();
    end
    if (stage[5].valid) begin
      result = result_of(stage[5]);
      if (stage[5].kind != PassComplete && stage[5].outcome == OutcomeDone &&
          stage[5].victim_wb) begin
        wb_lock_valid = 1;
        wb_lock_id = wb_id_t'(stage[5].wb_id);
        wb_lock_line = stage[5].victim_line;
      end
    end
    if (release_queue.size() != 0) begin
      rel = release_queue.pop_front();
      release_valid = 1;
      release_data.tracker = tracker_id_t'(rel.tracker);
      release_data.keep_way = rel.keep_way;
      if (!rel.keep_way && tr_has_way[rel.tracker]) begin
        c_valid[tr_set[rel.tracker]][tr_way[rel.tracker]] = 0;
      end
      tr_state[rel.tracker]   = TrIdle;
      tr_has_way[rel.tracker] = 0;
    end

    #1;
    if (buffer_mode) begin
      buffer_handshakes();
    end
    expected_replay = m_step(
        query_valid,
        query,
        result,
        wb_lock_valid,
        wb_lock_id,
        wb_lock_line,
        release_valid,
        release_data,
        wb_release_valid,
        wb_release_id
    );
    if (replay !== expected_replay) begin
      fail($sformatf(
           "replay %b, model %b (tracker %0d outcome %s)",
           replay,
           expected_replay,
           stage[5].tracker,
           stage[5].outcome.name()
           ));
    end
    exp_answer = m_answer;
    exp_wake = m_wake;
    expect_answer = query_valid;
    expect_valid = 1;
    if (stage[5].valid) begin
      finish_pass(stage[5], replay);
      if (stage[5].kind == PassComplete) seen["completion"]++;
      else if (replay) seen[{stage[5].outcome.name(), " replayed"}]++;
      else seen[stage[5].outcome.name()]++;
      if (wb_lock_valid) seen["writeback lock"]++;
      if (wb_lock_valid && dut.wb_release_q && dut.wb_release_id_q == wb_lock_id)
        seen["entry taken as its release is applied"]++;
    end
    if (release_valid) seen[release_data.keep_way?"release keeping way" : "release"]++;
    if (trace) begin
      if (stage[5].valid)
        $display(
            "%0d T5 t%0d %s %s line %h park %h victim %0d/%h wb %0d/%0d replay %b",
            cycle_count,
            stage[5].tracker,
            stage[5].kind.name(),
            stage[5].outcome.name(),
            stage[5].line,
            stage[5].park_line,
            stage[5].victim_valid,
            stage[5].victim_line,
            stage[5].victim_wb,
            stage[5].wb_id,
            replay
        );
      if (release_valid)
        $display(
            "%0d release t%0d keep %b", cycle_count, release_data.tracker, release_data.keep_way
        );
      if (wb_release_valid) $display("%0d wb release %0d", cycle_count, wb_release_id);
      if (|wake) $display("%0d wake %h", cycle_count, wake);
    end
    if (dut.release_pass.valid) seen["way passed on release"]++;
    if (dut.result_pass_on.valid) seen["way passed at T5"]++;
    if (dut.adopts_b) seen["way flush kept its handed line"]++;
    if (wb_release_valid) seen["writeback release"]++;
    if (|wake) seen["wake"]++;

    @(posedge clk);
    #1;
    cycle_count++;
  endtask

  task automatic run(int n);
    repeat (n) cycle();
  endtask

  task automatic reset_all();
    rst_n = 0;
    drive_idle();
    clear_slice();
    m_reset();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1;
  endtask

  // ---------------------------------------------------------------------
  // Helpers for directed tests
  // ---------------------------------------------------------------------

  task automatic issue(int t, int set_slot, line_addr_t line, pass_kind_e kind = PassLookup);
    tr_line[t] = line;
    tr_set[t] = set_slot;
    tr_kind[t] = kind;
    tr_completed[t] = 0;
    tr_state[t] = TrPending;
    pending.push_back(t);
  endtask

  task automatic give_up(int t, logic keep_way);
    release_queue.push_back('{tracker: t, keep_way: keep_way});
  endtask

  task automatic wb_done(int w);
    wb_release_queue.push_back(w);
  endtask

  // Runs until tracker t's pass is in stage k in the cycle just run
  task automatic run_to_stage(int t, int k);
    int guard;
    guard = 0;
    while (stage_of(
        t
    ) != k && guard < 100) begin
      cycle();
      guard++;
    end
    if (guard == 100) fail($sformatf("tracker %0d never reached T%0d", t, k));
  endtask

  task automatic settle();
    run(16);
  endtask

  task automatic put_line(int set_slot, int way_slot, line_addr_t line, logic dirty);
    c_valid[set_slot][way_slot] = 1;
    c_line[set_slot][way_slot]  = line;
    c_dirty[set_slot][way_slot] = dirty;
  endtask

  task automatic expect_state(int t, tr_state_e state, string what);
    if (tr_state[t] != state) begin
      fail($sformatf("%s: tracker %0d in %s, expected %s", what, t, tr_state[t].name(), state.name()
           ));
    end
  endtask

  task automatic begin_test();
    test_errors = 0;
    buffer_mode = 0;
    reset_all();
  endtask

  task automatic end_test(string name);
    if (test_errors == 0) begin
      tests_passed++;
      $display("TEST %s PASS", name);
    end else begin
      tests_failed++;
      $display("TEST %s FAIL (%0d errors)", name, test_errors);
    end
  endtask

  // ---------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------

  // Answers for a locked line, a free line in the same set and another set
  task automatic test_basic();
    line_addr_t line, other;
    begin_test();
    line  = line_of(0, 1);
    other = line_of(0, 2);
    put_line(0, 2, line, 0);
    issue(1, 0, line);
    settle();
    expect_state(1, TrActive, "hit");
    issue(2, 0, other);
    run_to_stage(2, 3);
    if (answer.line_locked || answer.way_locked != way_mask_t'(1) << WayNumber[2]) begin
      fail($sformatf("free line in a locked set: %p", answer));
    end
    settle();
    issue(3, 1, line_of(1, 2));
    run_to_stage(3, 3);
    if (answer.line_locked || answer.way_locked != '0) fail("other set not clean");
    settle();
    issue(4, 0, line);
    run_to_stage(4, 3);
    if (!answer.line_locked || answer.tail != holder_t'{wb: 1'b0, id: 6'd1}) begin
      fail($sformatf("locked line: %p", answer));
    end
    settle();
    expect_state(4, TrParked, "behind the holder");
    give_up(2, 1);
    give_up(3, 1);
    give_up(1, 1);
    settle();
    if (tr_wakes[4] != 1) fail("waiter not woken once");
    expect_state(4, TrActive, "woken waiter hits");
    give_up(4, 1);
    settle();
    end_test("basic_answer");
  endtask

  // R1: the holder releases in each cycle from one before T1 to T5+2 of a
  // pass that finds its line locked
  task automatic test_r1_alignment(logic holder_is_wb);
    line_addr_t line;
    int delay;
    longint released;
    for (int align = 0; align <= 7; align++) begin
      begin_test();
      line = line_of(2, 3);
      if (holder_is_wb) begin
        // Tracker 9 evicts the dirty line for tracker 8's miss, then leaves,
        // so only writeback entry 0 holds it
        put_line(2, 0, line, 1);
        put_line(2, 1, line_of(2, 4), 0);
        put_line(2, 2, line_of(2, 5), 0);
        put_line(2, 3, line_of(2, 6), 0);
        force_victim[9] = 0;
        issue(9, 2, line_of(2, 7));
        settle();
        give_up(9, 1);
        settle();
      end else begin
        put_line(2, 1, line, 0);
        issue(1, 2, line);
        settle();
      end
      if (align == 0) begin
        if (holder_is_wb) wb_done(0);
        else give_up(1, 1);
        cycle();
        released = cycle_count - 1;
        issue(5, 2, line);
      end else begin
        issue(5, 2, line);
        run_to_stage(5, (align > 5) ? 5 : align - 1);
        for (int extra = 6; extra < align; extra++) cycle();
        if (holder_is_wb) wb_done(0);
        else give_up(1, 1);
        cycle();
        released = cycle_count - 1;
      end
      settle();
      settle();
      case (align)
        0: begin
          if (tr_parks[5] != 0 || tr_replays[5] != 0) fail("released before T1, yet waited");
        end
        1, 2, 3, 4: begin
          if (tr_replays[5] != 1 || tr_parks[5] != 0) begin
            fail($sformatf(
                 "release at T%0d: %0d replays %0d parks", align, tr_replays[5], tr_parks[5]));
          end
        end
        default: begin
          if (tr_parks[5] != 1 || tr_wakes[5] != 1 || tr_replays[5] != 0) begin
            fail($sformatf(
                 "release at T%0d: %0d parks %0d wakes %0d replays",
                 align,
                 tr_parks[5],
                 tr_wakes[5],
                 tr_replays[5]
                 ));
          end
          delay = int'(tr_wake_cycle[5] - released);
          if (delay != 2) fail($sformatf("woken %0d cycles after the release", delay));
        end
      endcase
      if (tr_dones[5] != 1) fail("waiter never completed");
      end_test($sformatf("r1_%s_release_at_t%0d", holder_is_wb ? "wb" : "tracker", align));
    end
  endtask

  // R5: waiters on both lines of one miss; the writeback entry holds the
  // victim until B, in either order against the tracker's release
  task automatic test_r5(int order);
    line_addr_t fill, victim;
    begin_test();
    fill   = line_of(3, 1);
    victim = line_of(3, 2);
    put_line(3, 0, victim, 1);
    put_line(3, 1, line_of(3, 3), 0);
    put_line(3, 2, line_of(3, 4), 0);
    put_line(3, 3, line_of(3, 5), 0);
    force_victim[10] = 0;
    issue(10, 3, fill);
    settle();
    expect_state(10, TrActive, "miss done");
    issue(11, 3, fill);
    run_to_stage(11, 3);
    if (answer.tail != holder_t'{wb: 1'b0, id: 6'd10}) fail("fill line tail is not the miss");
    issue(12, 3, victim);
    run_to_stage(12, 3);
    if (answer.tail != holder_t'{wb: 1'b1, id: 6'd0})
      fail("victim tail is not the writeback entry");
    settle();
    expect_state(11, TrParked, "fill waiter");
    expect_state(12, TrParked, "victim waiter");
    case (order)
      0: begin
        give_up(10, 1);
        settle();
        if (tr_wakes[11] != 1 || tr_wakes[12] != 0) fail("tracker release woke the wrong waiters");
        wb_done(0);
        settle();
      end
      1: begin
        wb_done(0);
        settle();
        if (tr_wakes[11] != 0 || tr_wakes[12] != 0) fail("B before the release woke a waiter");
        give_up(10, 1);
        settle();
      end
      default: begin
        give_up(10, 1);
        wb_done(0);
        settle();
      end
    endcase
    if (tr_wakes[11] != 1 || tr_wakes[12] != 1) fail("both waiters must be woken once");
    expect_state(11, TrActive, "fill waiter done");
    expect_state(12, TrActive, "victim waiter done");
    end_test($sformatf(
             "r5_two_lines_%s",
             order == 0 ? "release_then_b" : order == 1 ? "b_then_release" : "together"
             ));
  endtask

  // Three waiters on one line are woken one by one, in arrival order
  task automatic test_chain();
    line_addr_t line;
    begin_test();
    line = line_of(1, 5);
    put_line(1, 3, line, 0);
    issue(20, 1, line);
    settle();
    for (int t = 21; t <= 23; t++) begin
      issue(t, 1, line);
      run_to_stage(t, 3);
      if (answer.tail != holder_t'{wb: 1'b0, id: 6'(t - 1)})
        fail($sformatf("tracker %0d tail", t));
      settle();
      expect_state(t, TrParked, "waiter");
    end
    for (int t = 20; t <= 22; t++) begin
      // Tracker 30 looks up the set while the woken waiter has not yet
      // retried, so the way must already be locked by the waiter
      give_up(t, 1);
      cycle();
      issue(30, 1, line_of(1, 6));
      run_to_stage(30, 3);
      if (!answer.way_locked[WayNumber[3]]) fail("way lock not handed down");
      if (tr_state[t+1] == TrActive) fail("waiter retried before the check");
      settle();
      expect_state(t + 1, TrActive, "next waiter");
      for (int u = t + 2; u <= 23; u++) expect_state(u, TrParked, "later waiter");
      give_up(30, 1);
      settle();
    end
    if (wake_order.size() != 3 || wake_order[0] != 21 || wake_order[1] != 22 ||
        wake_order[2] != 23) begin
      fail($sformatf("wake order %p", wake_order));
    end
    give_up(23, 1);
    settle();
    end_test("chain_of_three");
  endtask

  // A miss whose ways are all locked queues on one way, gets that way and
  // the line in it ahead of the line's other waiters, and keeps later
  // requests for its own line behind itself
  task automatic test_park_way(logic evict_it);
    line_addr_t miss;
    begin_test();
    for (int w = 0; w < NumWays; w++) begin
      put_line(0, w, line_of(0, 10 + w), 0);
      issue(w, 0, line_of(0, 10 + w));
      settle();
    end
    // A waiter already queued on way 2's line
    issue(4, 0, line_of(0, 12));
    settle();
    miss = line_of(0, 20);
    force_park[5] = 2;
    issue(5, 0, miss);
    run_to_stage(5, 3);
    if (answer.way_locked != way_mask_t'((1 << WayNumber[0]) | (1 << WayNumber[1]) |
                                         (1 << WayNumber[2]) | (1 << WayNumber[3]))) begin
      fail("all four ways should be locked");
    end
    settle();
    expect_state(5, TrParked, "park way");
    issue(6, 0, miss);
    run_to_stage(6, 3);
    if (answer.tail != holder_t'{wb: 1'b0, id: 6'd5})
      fail("own line not locked by the parked miss");
    settle();
    issue(7, 0, line_of(0, 12));
    run_to_stage(7, 3);
    if (answer.tail != holder_t'{wb: 1'b0, id: 6'd4})
      fail("way's line tail is not its last waiter");
    settle();

    if (!evict_it) begin
      // Way 0 is freed for good, so the miss fills it instead of way 2
      give_up(0, 0);
      settle();
    end
    force_victim[5] = 2;

    // Way 2's holder leaves with the line in place: the miss gets the way
    // and the line before the hit that waited on it
    give_up(2, 1);
    settle();
    expect_state(5, TrActive, "miss filled");
    if (evict_it) begin
      if (c_line[0][2] != miss) fail("miss did not take way 2");
      expect_state(4, TrParked, "waiter on the evicted line");
    end else begin
      if (c_line[0][0] != miss) fail("miss did not take the free way");
      expect_state(4, TrActive, "waiter on the kept line");
    end
    expect_state(6, TrParked, "waiter on the miss line");
    expect_state(7, TrParked, "later waiter on the way's line");
    give_up(1, 1);
    give_up(3, 1);
    settle();
    give_up(5, 1);
    settle();
    expect_state(6, TrActive, "miss line waiter");
    expect_state(4, TrActive, "first waiter on the way's line");
    expect_state(7, TrParked, "second waiter on the way's line");
    give_up(4, 1);
    settle();
    expect_state(7, TrActive, "second waiter on the way's line");
    end_test(evict_it ? "park_way_evicts_line" : "park_way_passes_line_on");
  endtask

  // Misses that may use only one way take it in the order they arrived, also
  // when one new miss arrives during every fill and the line in the way
  // changes each time
  task automatic test_way_order(int rounds, logic with_hit);
    int order[$];
    int expected[$];
    int holder;
    int next_miss;
    line_addr_t hit_line;
    logic hit_waiting;
    begin_test();
    hit_waiting = 0;
    for (int t = 1; t <= rounds + 3; t++) only_way[t] = 0;

    // Miss 1 fills the way, misses 2 and 3 park on it
    issue(1, 0, line_of(0, 1));
    settle();
    expect_state(1, TrActive, "first fill");
    order.push_back(1);
    issue(2, 0, line_of(0, 2));
    settle();
    issue(3, 0, line_of(0, 3));
    settle();
    expect_state(2, TrParked, "second miss");
    expect_state(3, TrParked, "third miss");
    for (int t = 2; t <= rounds + 3; t++) expected.push_back(t);
    expected.push_front(1);

    // Each round the holder leaves with its line in the way, and one new
    // miss has arrived during its fill
    holder = 1;
    next_miss = 4;
    for (int round = 0; round < rounds + 2; round++) begin
      if (with_hit && round == 1) begin
        // A hit on the line in the way arrives after the misses parked
        hit_line = c_line[0][0];
        issue(40, 0, hit_line);
        hit_waiting = 1;
        settle();
        expect_state(40, TrParked, "hit behind the fill");
      end
      give_up(holder, 1);
      settle();
      if (hit_waiting && tr_state[40] == TrActive) begin
        give_up(40, 1);
        hit_waiting = 0;
        settle();
      end
      holder = -1;
      for (int t = 1; t <= rounds + 3; t++) begin
        if (tr_state[t] == TrActive && tr_dones[t] == 1 && t != order[$]) holder = t;
      end
      if (holder < 0) begin
        fail($sformatf("round %0d: no miss took the way", round));
        break;
      end
      order.push_back(holder);
      if (next_miss <= rounds + 3) begin
        issue(next_miss, 0, line_of(0, next_miss));
        settle();
        next_miss++;
      end
    end
    if (holder >= 0) begin
      give_up(holder, 1);
      settle();
    end
    if (hit_waiting) fail("the hit never ran");
    if (order != expected[0:order.size()-1]) begin
      fail($sformatf("way taken in order %p, arrival order %p", order, expected));
    end
    end_test(with_hit ? "way_order_with_hit" : "way_order");
  endtask


  // A hit waiting on a line gets the way lock with it, then ends in an error
  // without touching the line. The way must stay locked for the next waiter
  // on the line, or a miss in the set could evict the line from under it.
  task automatic test_error_keeps_way();
    line_addr_t line;
    begin_test();
    line = line_of(2, 4);
    put_line(2, 1, line, 0);
    issue(1, 2, line);
    settle();
    force_error[2] = 1;
    issue(2, 2, line);
    settle();
    issue(3, 2, line);
    settle();
    expect_state(2, TrParked, "first waiter");
    expect_state(3, TrParked, "second waiter");
    give_up(1, 1);
    settle();
    expect_state(2, TrActive, "first waiter answered with an error");
    expect_state(3, TrParked, "second waiter");

    // The errored request leaves without keeping the way, as a tracker that
    // took no way of its own would
    give_up(2, 0);
    cycle();
    only_way[4] = 1;
    issue(4, 2, line_of(2, 9));
    run_to_stage(4, 3);
    if (!answer.way_locked[WayNumber[1]]) fail("way of the waited-on line not locked");
    settle();
    if (c_line[2][1] != line) fail("the waited-on line was evicted");
    expect_state(3, TrActive, "second waiter hits");
    expect_state(4, TrParked, "miss waits for the way");
    give_up(3, 1);
    settle();
    expect_state(4, TrActive, "miss takes the way after the hit");
    end_test("error_keeps_way");
  endtask

  // A writeback entry released and taken again by the next T5
  task automatic test_wb_reuse();
    begin_test();
    put_line(1, 0, line_of(1, 1), 1);
    put_line(1, 1, line_of(1, 2), 1);
    put_line(1, 2, line_of(1, 3), 0);
    put_line(1, 3, line_of(1, 4), 0);
    force_victim[1] = 0;
    issue(1, 1, line_of(1, 5));
    settle();
    give_up(1, 1);
    settle();
    force_victim[2] = 1;
    issue(2, 1, line_of(1, 6));
    run_to_stage(2, 3);
    wb_done(0);
    cycle();
    if (!(wb_release_valid && wb_release_id == 0)) fail("entry 0 not released at T4");
    cycle();
    if (!(wb_lock_valid && wb_lock_id == 0)) fail("entry 0 not taken again at T5");
    settle();
    issue(3, 1, line_of(1, 2));
    run_to_stage(3, 3);
    if (answer.tail != holder_t'{wb: 1'b1, id: 6'd0})
      fail("new owner of entry 0 does not hold its line");
    settle();
    issue(4, 1, line_of(1, 1));
    run_to_stage(4, 3);
    if (answer.line_locked) fail("old line of entry 0 still locked");
    settle();
    end_test("wb_entry_reuse");
  endtask

  // A flush of a locked way queues on the way with no line of its own, and
  // takes the way and its line ahead of a later request for the line
  task automatic test_flush_way();
    line_addr_t line;
    begin_test();
    line = line_of(2, 9);
    put_line(2, 1, line, 0);
    issue(1, 2, line);
    settle();
    tr_flush[6]   = 1;
    force_park[6] = 1;
    issue(6, 2, '0, PassMaint);
    settle();
    expect_state(6, TrParked, "flush behind the locked way");
    issue(7, 2, line);
    run_to_stage(7, 3);
    if (answer.tail != holder_t'{wb: 1'b0, id: 6'd1}) fail("way's line not held by its hit");
    settle();
    issue(8, 2, '0);
    run_to_stage(8, 3);
    if (answer.line_locked) fail("the flush locked a line of its own");
    settle();
    give_up(1, 1);
    settle();
    if (tr_wakes[6] != 1) fail("flush not woken");
    expect_state(6, TrActive, "flush done");

    // The woken flush holds the line, so the request stays behind it until
    // the flush has invalidated the line and let it go
    expect_state(7, TrParked, "request behind the flush");
    issue(9, 2, line);
    run_to_stage(9, 3);
    if (answer.tail != holder_t'{wb: 1'b0, id: 6'd7}) fail("request not the line's tail");
    settle();
    give_up(6, 0);
    settle();
    if (tr_wakes[7] != 1) fail("request not woken by the flush");
    expect_state(7, TrActive, "request after the flush");
    expect_state(9, TrParked, "second request behind the first");
    end_test("flush_way_parks");
  endtask

  // Scrub steps: an invalid or locked way is skipped with no lock taken, a
  // valid way is held with its line until the step ends, and a request for
  // that line waits behind the step and then gets the way
  task automatic test_scrub_step();
    line_addr_t line;
    line_addr_t held;
    begin_test();
    line = line_of(3, 4);
    held = line_of(3, 5);
    put_line(3, 0, line, 0);
    put_line(3, 1, held, 0);
    issue(1, 3, held);
    settle();
    expect_state(1, TrActive, "request holding its way");

    tr_scrub[10]   = 1;
    scrub_slot[10] = 2;
    issue(10, 3, '0, PassMaint);
    settle();
    expect_state(10, TrActive, "scrub of an invalid way");
    if (dut.a_valid_q[10] || dut.way_a_q[10].valid) fail("scrub of an invalid way holds a lock");
    give_up(10, 0);
    settle();

    tr_scrub[11]   = 1;
    scrub_slot[11] = 1;
    issue(11, 3, '0, PassMaint);
    settle();
    expect_state(11, TrActive, "scrub of a locked way");
    if (dut.a_valid_q[11] || dut.way_a_q[11].valid) fail("scrub of a locked way holds a lock");
    if (!dut.a_valid_q[1] || dut.a_next_q[1].valid) fail("scrub of a locked way queued on it");
    give_up(11, 0);
    settle();

    tr_scrub[12]   = 1;
    scrub_slot[12] = 0;
    issue(12, 3, '0, PassMaint);
    settle();
    expect_state(12, TrActive, "scrub of a valid way");
    if (!dut.a_valid_q[12] || dut.a_line_q[12] != line || !dut.way_a_q[12].valid
        || dut.way_a_q[12].way != way_t'(WayNumber[0])) begin
      fail("scrubbed way and line not locked");
    end

    issue(13, 3, line);
    run_to_stage(13, 3);
    if (!answer.line_locked || answer.tail != holder_t'{wb: 1'b0, id: 6'd12}) begin
      fail($sformatf("request not behind the scrub step: %p", answer));
    end
    settle();
    expect_state(13, TrParked, "request behind the scrub step");

    issue(14, 3, line_of(3, 6));
    run_to_stage(14, 3);
    if (!answer.way_locked[WayNumber[0]]) fail("scrubbed way open to a miss");
    settle();
    run(40);
    expect_state(13, TrParked, "request still behind the scrub step");

    give_up(12, 1);
    settle();
    if (tr_wakes[13] != 1) fail("request not woken when the step ended");
    expect_state(13, TrActive, "request after the scrub step");
    if (!dut.way_a_q[13].valid || dut.way_a_q[13].way != way_t'(WayNumber[0])) begin
      fail("way not held by the request after the step");
    end
    give_up(1, 1);
    give_up(13, 1);
    give_up(14, 1);
    settle();
    end_test("scrub_step");
  endtask

  // The buffer hands an entry back on a drop or on B, and a miss needing an
  // entry has its T5 from the cycle of the drop or B to five cycles later.
  // Whichever entry it gets, its victim must stay locked until that entry's
  // own B, and the waiter on the old entry's line must keep its place.
  task automatic test_buffer_reuse(logic by_b, int offset);
    line_addr_t fill_old, fill_new, victim_old, victim_new;
    int entry_old, entry_new;
    longint  event_cycle;
    holder_t holder;
    begin_test();
    buffer_mode = 1;
    fill_old = line_of(1, 5);
    fill_new = line_of(1, 6);
    victim_old = line_of(1, 1);
    victim_new = line_of(1, 2);
    put_line(1, 0, victim_old, 1);
    put_line(1, 1, victim_new, 1);
    put_line(1, 2, line_of(1, 3), 0);
    put_line(1, 3, line_of(1, 4), 0);

    // First eviction and a waiter on its line
    force_victim[1] = 0;
    issue(1, 1, fill_old);
    settle();
    expect_state(1, TrActive, "first miss");
    entry_old = taken_entry[1];
    if (entry_old < 0) fail("first miss took no writeback entry");
    issue(12, 1, victim_old);
    settle();
    expect_state(12, TrParked, "waiter on the first victim");

    // For B, the line is written and the miss leaves before the response
    if (by_b) begin
      fill_entry(entry_old);
      commit_queue.push_back('{id: entry_old, drop: 1'b0});
      give_up(1, 1);
      settle();
      if (!written[entry_old]) fail("first victim not written");
      expect_state(12, TrParked, "waiter before B");
    end

    // Drop or B of the first entry against the second miss's T5
    force_victim[3] = 1;
    event_cycle = -1;
    for (int i = -4; i <= 2; i++) begin
      if (i == offset - 4) issue(3, 1, fill_new);
      if (i == 0) begin
        if (by_b) b_queue.push_back(entry_old);
        else commit_queue.push_back('{id: entry_old, drop: 1'b1});
        event_cycle = longint'(cycle_count);
      end
      cycle();
    end
    settle();
    expect_state(3, TrActive, "second miss");
    entry_new = taken_entry[3];
    if (entry_new < 0) fail("second miss took no writeback entry");
    if (by_b) begin
      if (tr_wakes[12] != 1) fail("waiter on the first victim not woken by B");
      else if (tr_wake_cycle[12] <= event_cycle) fail("waiter woken before B");
    end else begin
      expect_state(12, TrParked, "waiter behind the first miss after the drop");
    end

    // The second victim is held by the miss and then by its entry until B
    force_victim[13] = 3;
    issue(13, 1, victim_new);
    run_to_stage(13, 3);
    holder = '{wb: 1'b1, id: tracker_id_t'(entry_new)};
    if (!answer.line_locked || answer.tail != holder) begin
      fail($sformatf("second victim not held by entry %0d: %p", entry_new, answer));
    end
    settle();
    expect_state(13, TrParked, "waiter on the second victim");
    give_up(3, 1);
    settle();
    expect_state(13, TrParked, "waiter on the second victim before B");
    fill_entry(entry_new);
    commit_queue.push_back('{id: entry_new, drop: 1'b0});
    settle();
    if (!written[entry_new]) fail("second victim not written");
    expect_state(13, TrParked, "waiter on the written second victim");
    b_queue.push_back(entry_new);
    settle();
    if (tr_wakes[13] != 1) fail("waiter on the second victim not woken by B");
    expect_state(13, TrActive, "waiter on the second victim done");

    // Drain
    force_victim[12] = 2;
    if (!by_b) begin
      give_up(1, 1);
      settle();
    end
    if (tr_wakes[12] != 1) fail("waiter on the first victim not woken once");
    expect_state(12, TrActive, "waiter on the first victim done");
    give_up(12, 1);
    give_up(13, 1);
    settle();
    if (dut.a_valid_q != '0 || dut.b_valid_q != '0 || dut.wb_valid_q != '0 ||
        dut.parked_q != '0 || m_chain.size() != 0) begin
      fail("locks left at the end");
    end
    end_test($sformatf("buffer_%s_then_t5_at_plus%0d", by_b ? "b" : "drop", offset));
  endtask

  // ---------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------

  task automatic test_random(int cycles, int resets, logic with_buffer);
    int   drained;
    logic busy;
    begin_test();
    seen.delete();
    random_mode = 1;
    buffer_mode = with_buffer;
    for (int part = 0; part <= resets; part++) begin
      random_trackers = $urandom_range(TRACKERS, 6);
      run(cycles / (resets + 1));
      if (part != resets) begin
        // Reset in mid-traffic
        reset_all();
      end
    end

    // Drain: every parked tracker must be woken and finish
    drained = 0;
    busy = 1;
    while (busy && drained < DrainLimit) begin
      cycle(1'b0);
      drained++;
      busy = 0;
      for (int t = 0; t < TRACKERS; t++) begin
        if (tr_state[t] != TrIdle) busy = 1;
      end
      for (int w = 0; w < WbEntries; w++) begin
        if (wb_busy[w]) busy = 1;
      end
      if (commit_queue.size() != 0 || beat_queue.size() != 0 || b_queue.size() != 0) busy = 1;
      for (int k = 1; k <= Stages; k++) begin
        if (stage[k].valid) busy = 1;
      end
    end
    if (busy) begin
      for (int t = 0; t < TRACKERS; t++) begin
        if (tr_state[t] != TrIdle)
          fail($sformatf("tracker %0d stuck in %s", t, tr_state[t].name()));
      end
    end
    repeat (16) cycle(1'b0);
    if (dut.a_valid_q != '0 || dut.b_valid_q != '0 || dut.wb_valid_q != '0 ||
        dut.parked_q != '0) begin
      fail("lock table not empty after the drain");
    end
    if (m_chain.size() != 0) begin
      fail("locks left after the drain");
      foreach (m_chain[line]) $display("  line %h held by %p", line, m_chain[line]);
    end
    random_mode = 0;
    foreach (seen[what]) $display("  %s: %0d", what, seen[what]);
    end_test(with_buffer ? "random_with_buffer" : "random");
  endtask

  // ---------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------

  initial begin
    string which;
    int cycles;
    errors = 0;
    tests_passed = 0;
    tests_failed = 0;
    cycle_count = 0;
    random_mode = 0;
    buffer_mode = 0;
    random_trackers = TRACKERS;
    rst_n = 0;
    drive_idle();
    clear_slice();
    m_reset();
    if (!$value$plusargs("test=%s", which)) which = "all";
    trace = $test$plusargs("trace");
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;

    if (which == "all" || which == "directed") begin
      test_basic();
      test_r1_alignment(0);
      test_r1_alignment(1);
      for (int order = 0; order < 3; order++) test_r5(order);
      test_chain();
      test_park_way(1);
      test_park_way(0);
      test_way_order(6, 0);
      test_way_order(6, 1);
      test_error_keeps_way();
      test_wb_reuse();
      test_flush_way();
      test_scrub_step();
      for (int offset = 0; offset <= 5; offset++) begin
        test_buffer_reuse(0, offset);
        test_buffer_reuse(1, offset);
      end
    end
    if (which == "all" || which == "random") begin
      test_random(cycles, 1, 0);
      test_random(cycles, 1, 1);
    end

    $display("lock table: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $error("lock table tests failed");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(10 * 400000);
    $error("watchdog: simulation did not finish");
    $finish;
  end

endmodule
