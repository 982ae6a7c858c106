// Self-checking testbench of the writeback buffer and AXI4 master

`timescale 1ns / 1ps

module tb_wb_axi;
  import smn_pkg::*;
  import smn_slice_pkg::*;

  localparam int unsigned TRACKERS = 48;
  localparam int unsigned MaxCycles = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic      free;
  wb_id_t    alloc_id;
  logic      alloc_valid;
  wb_alloc_t alloc;
  logic      alloc_want;
  wb_alloc_t alloc_next;

  // Like the tag pipe at T5, take the offered entry in the same cycle
  assign alloc_valid = alloc_want && free;
  always_comb begin
    alloc = alloc_next;
    alloc.wb_id = alloc_id;
  end
  logic           [1:0] data_valid;
  wb_data_t       [1:0] data;
  logic                 data_ready;
  logic                 claim_valid;
  wb_id_t               claim_id;
  logic                 commit_valid;
  wb_id_t               commit_id;
  logic                 drop;
  logic                 done_valid;
  wb_done_t             done;
  logic                 release_valid;
  wb_id_t               release_id;
  logic                 mem_read_valid;
  mem_read_t            mem_read;
  logic                 mem_read_ready;
  logic                 line_valid;
  linebuf_write_t       line_beat;
  logic                 line_ready;
  logic                 read_done_valid;
  mem_read_done_t       read_done;
  logic awvalid, awready, wvalid, wready, bvalid, bready;
  logic arvalid, arready, rvalid, rready;
  axi_ax_t aw, ar;
  axi_w_t       w;
  axi_b_t       b;
  axi_r_t       r;
  error_event_t error_event;
  error_event_t write_error_event;

  smn_wb_axi #(
      .TRACKERS(TRACKERS)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .free_o               (free),
      .alloc_id_o           (alloc_id),
      .alloc_valid_i        (alloc_valid),
      .alloc_i              (alloc),
      .wb_data_valid_i      (data_valid),
      .wb_data_i            (data),
      .wb_data_ready_o      (data_ready),
      .wb_claim_valid_i     (claim_valid),
      .wb_claim_id_i        (claim_id),
      .wb_commit_valid_i    (commit_valid),
      .wb_commit_id_i       (commit_id),
      .wb_drop_i            (drop),
      .wb_done_valid_o      (done_valid),
      .wb_done_o            (done),
      .wb_release_valid_o   (release_valid),
      .wb_release_id_o      (release_id),
      .mem_read_valid_i     (mem_read_valid),
      .mem_read_i           (mem_read),
      .mem_read_ready_o     (mem_read_ready),
      .linebuf_write_valid_o(line_valid),
      .linebuf_write_o      (line_beat),
      .linebuf_write_ready_i(line_ready),
      .mem_read_done_valid_o(read_done_valid),
      .mem_read_done_o      (read_done),
      .m_axi_awvalid_o      (awvalid),
      .m_axi_awready_i      (awready),
      .m_axi_aw_o           (aw),
      .m_axi_wvalid_o       (wvalid),
      .m_axi_wready_i       (wready),
      .m_axi_w_o            (w),
      .m_axi_bvalid_i       (bvalid),
      .m_axi_bready_o       (bready),
      .m_axi_b_i            (b),
      .m_axi_arvalid_o      (arvalid),
      .m_axi_arready_i      (arready),
      .m_axi_ar_o           (ar),
      .m_axi_rvalid_i       (rvalid),
      .m_axi_rready_o       (rready),
      .m_axi_r_i            (r),
      .error_event_o        (error_event),
      .write_error_event_o  (write_error_event)
  );

  // ---------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------

  typedef enum {
    TbFree,
    TbOpen,
    TbCommitted,
    TbWritten,
    TbReleasing
  } tb_entry_e;

  typedef struct {
    tb_entry_e   state;
    line_addr_t  line;
    line_t       data;
    bit          notify;
    tracker_id_t tracker;
    bit          dropping;
    bit          beat_sent[2];
    bit          from_array;
    bit          claim_sent;
    int          claim_cycle;
    bit          race;
    bit          stray_sent[2];
    int          offered_from;
    bit          commit_sent;
    int          commit_after;
    int          alloc_cycle;
    bit          slverr;
  } entry_t;

  typedef struct {
    bit         valid;
    line_addr_t line;
    line_t      data;
    logic [1:0] resp[2];
    int         ready_at;
    int         sent;
    int         seen;
  } read_t;

  typedef struct {
    axi_id_t    id;
    int         ready_at;
    logic [1:0] resp;
  } b_t;

  typedef struct {
    error_kind_e kind;
    line_addr_t  line;
  } event_t;

  entry_t   entries              [WbEntries];
  read_t    reads                [ TRACKERS];
  int       commit_order         [        $];
  axi_ax_t  aw_seen              [        $];
  int       w_beats_of_head;
  line_t    w_line;
  b_t       b_pending            [        $];
  event_t   event_expect         [        $];
  int       release_expect       [int];
  wb_done_t done_expect          [int];
  int       free_trackers        [        $];
  int       ar_order             [        $];

  int       errors;
  int       cycle;
  int       writes_done;
  int       reads_done;
  int       reordered_reads;
  int       last_read_done_issue;
  int write_errors_seen, read_errors_seen;

  // Knobs, in percent per cycle
  int alloc_rate;
  int read_rate;
  int ready_rate;
  int line_ready_rate;
  int drop_share;
  int error_share;
  int min_latency;
  int max_latency;
  bit quick_data;
  int race_share;
  int races;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic line_t random_line();
    line_t line;
    for (int word = 0; word < LineW / 32; word++) line[word*32+:32] = $urandom;
    return line;
  endfunction

  function automatic line_addr_t random_line_addr();
    return {8'($urandom), 32'($urandom)};
  endfunction

  function automatic int latency();
    return $urandom_range(max_latency, min_latency);
  endfunction

  function automatic int lowest_free();
    for (int entry = 0; entry < WbEntries; entry++) begin
      if (entries[entry].state == TbFree && entries[entry].offered_from <= cycle) return entry;
    end
    return -1;
  endfunction

  function automatic void expect_event(error_kind_e kind, line_addr_t line);
    event_t expected;
    expected.kind = kind;
    expected.line = line;
    event_expect.push_back(expected);
  endfunction

  // ---------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------

  task automatic check_release();
    int entry;
    if (done_valid) begin
      entry = int'(done.wb_id);
      if (!done_expect.exists(entry)) begin
        fail($sformatf("unexpected wb_done for entry %0d", entry));
      end else begin
        if (done !== done_expect[entry]) fail($sformatf("wb_done fields of entry %0d", entry));
        done_expect.delete(entry);
      end
    end
    if (release_valid) begin
      entry = int'(release_id);
      if (!release_expect.exists(entry)) begin
        fail($sformatf("unexpected release of entry %0d", entry));
      end else begin
        release_expect.delete(entry);
        if (done_expect.exists(entry))
          fail($sformatf("entry %0d released without its wb_done", entry));
        // The lock table drops the old line lock with this release, so the entry is offered
        // again only from the next cycle
        entries[entry].state = TbFree;
        entries[entry].offered_from = cycle + 1;
      end
    end
  endtask

  task automatic check_one_event(error_event_t seen, error_kind_e kind);
    bit found;
    if (!seen.valid) return;
    found = 1'b0;
    if (seen.kind != kind) fail($sformatf("error event kind %0d on the wrong output", seen.kind));
    for (int index = 0; index < event_expect.size(); index++) begin
      if (event_expect[index].kind == seen.kind && event_expect[index].line == seen.line_addr) begin
        event_expect.delete(index);
        found = 1'b1;
        break;
      end
    end
    if (!found)
      fail($sformatf("unexpected error event kind %0d line %h", seen.kind, seen.line_addr));
  endtask

  task automatic check_event();
    check_one_event(error_event, EvAxiRead);
    check_one_event(write_error_event, EvAxiWrite);
  endtask

  // AW and W in order, each write checked against the entry it names
  task automatic check_aw_w();
    if (awvalid && awready) begin
      int entry;
      entry = int'(aw.id);
      if (commit_order.size() == 0 || commit_order[0] != entry) begin
        fail($sformatf("AW for entry %0d out of commit order", entry));
      end else begin
        void'(commit_order.pop_front());
      end
      if (aw.addr !== {entries[entry].line, 6'b0} || aw.len !== 8'd1 || aw.size !== 3'd5 ||
          aw.burst !== 2'b01) begin
        fail($sformatf("AW fields of entry %0d", entry));
      end
      if (entries[entry].state != TbCommitted)
        fail($sformatf("AW for entry %0d not committed", entry));
      aw_seen.push_back(aw);
    end
    if (wvalid && wready) begin
      int entry;
      if (aw_seen.size() == 0) begin
        fail("W beat before its AW");
        return;
      end
      entry = int'(aw_seen[0].id);
      if (w.strb !== '1) fail("WSTRB not all ones");
      if (w.last !== logic'(w_beats_of_head == 1)) fail("WLAST");
      if (w.data !== entries[entry].data[w_beats_of_head*BeatW+:BeatW]) begin
        fail($sformatf("W data of entry %0d beat %0d", entry, w_beats_of_head));
      end
      if (w_beats_of_head == 1) begin
        b_t response;
        void'(aw_seen.pop_front());
        w_beats_of_head = 0;
        entries[entry].state = TbWritten;
        response.id = axi_id_t'(entry);
        response.ready_at = cycle + latency();
        response.resp = entries[entry].slverr ? AxiRespSlverr : AxiRespOkay;
        b_pending.push_back(response);
      end else begin
        w_beats_of_head = 1;
      end
    end
  endtask

  // B in any order once its latency has passed
  b_t b_current;
  bit b_busy;

  task automatic drive_b();
    if (bvalid && bready) begin
      int entry;
      entry  = int'(b.id);
      b_busy = 1'b0;
      writes_done++;
      release_expect[entry] = 1;
      if (entries[entry].notify) begin
        wb_done_t expected;
        expected.wb_id = wb_id_t'(entry);
        expected.line_addr = entries[entry].line;
        expected.notify = 1'b1;
        expected.tracker = entries[entry].tracker;
        expected.error = b.resp[1];
        done_expect[entry] = expected;
      end
      if (b.resp[1]) expect_event(EvAxiWrite, entries[entry].line);
      entries[entry].state = TbReleasing;
    end
    if (!b_busy) begin
      int ready[$];
      foreach (b_pending[index]) begin
        if (b_pending[index].ready_at <= cycle) ready.push_back(index);
      end
      if (ready.size() != 0) begin
        int pick;
        pick = ready[$urandom_range(ready.size()-1)];
        b_current = b_pending[pick];
        b_pending.delete(pick);
        b_busy = 1'b1;
      end
    end
    bvalid <= b_busy;
    b <= '{id: b_current.id, resp: b_current.resp};
  endtask

  // AR accepted and R beats of any ready read, interleaved across IDs
  int r_current;
  bit r_busy;

  task automatic drive_ar_r();
    if (arvalid && arready) begin
      int tracker;
      tracker = int'(ar.id);
      if (!reads[tracker].valid) fail($sformatf("AR for tracker %0d with no read", tracker));
      if (ar.addr !== {reads[tracker].line, 6'b0} || ar.len !== 8'd1 || ar.size !== 3'd5 ||
          ar.burst !== 2'b01) begin
        fail($sformatf("AR fields of tracker %0d", tracker));
      end
      reads[tracker].ready_at = cycle + latency();
      ar_order.push_back(tracker);
    end
    if (rvalid && rready) begin
      reads[r_current].sent++;
      r_busy = 1'b0;
    end
    if (!r_busy) begin
      int ready[$];
      foreach (ar_order[index]) begin
        int tracker = ar_order[index];
        if (reads[tracker].ready_at <= cycle && reads[tracker].sent < 2) ready.push_back(index);
      end
      if (ready.size() != 0) begin
        int index;
        int pick;
        pick = $urandom_range(ready.size() - 1);
        index = ready[pick];
        r_current = ar_order[index];
        if (index != 0) reordered_reads++;
        if (reads[r_current].sent == 1) ar_order.delete(index);
        r_busy = 1'b1;
      end
    end
    rvalid <= r_busy;
    r.id   <= axi_id_t'(r_current);
    r.data <= reads[r_current].data[reads[r_current].sent*BeatW+:BeatW];
    r.resp <= reads[r_current].resp[reads[r_current].sent];
    r.last <= (reads[r_current].sent == 1);
  endtask

  task automatic check_reads();
    if (line_valid && line_ready) begin
      int tracker;
      int beat;
      tracker = int'(line_beat.tracker);
      beat = int'(line_beat.beat);
      if (!reads[tracker].valid) begin
        fail($sformatf("line buffer beat for idle tracker %0d", tracker));
      end else begin
        if (beat != reads[tracker].seen) fail($sformatf("tracker %0d beat order", tracker));
        if (line_beat.data !== reads[tracker].data[beat*BeatW+:BeatW])
          fail($sformatf("tracker %0d read data", tracker));
        if (line_beat.error !== reads[tracker].resp[beat][1])
          fail($sformatf("tracker %0d beat error flag", tracker));
        reads[tracker].seen++;
      end
    end
    if (read_done_valid) begin
      int tracker;
      bit failed;
      tracker = int'(read_done.tracker);
      if (!reads[tracker].valid || reads[tracker].seen != 2) begin
        fail($sformatf("mem_read_done for tracker %0d before its beats", tracker));
      end else begin
        failed = reads[tracker].resp[0][1] || reads[tracker].resp[1][1];
        if (read_done.error !== failed)
          fail($sformatf("mem_read_done error of tracker %0d", tracker));
        if (failed) begin
          expect_event(EvAxiRead, reads[tracker].line);
          read_errors_seen++;
        end
        reads[tracker].valid = 1'b0;
        free_trackers.push_back(tracker);
        reads_done++;
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Drivers: allocation, data, commit or drop, memory reads
  // ---------------------------------------------------------------------

  int blocked_allocs, offered_allocs, busy_entries, peak_entries;
  int alloc_backlog, read_backlog;
  int alloc_phase, read_phase;
  bit steady_demand;
  int data_entry_q;
  int data_beat_q;
  bit port0_pending;
  entry_t pending_entry;

  task automatic drive_writebacks();
    int expected_free;
    // The offered entry is the lowest one free in our own bookkeeping
    expected_free = lowest_free();
    if (free !== (expected_free >= 0)) fail("free_o disagrees with the free entries");
    if (free && int'(alloc_id) != expected_free) begin
      fail($sformatf("alloc_id_o %0d, lowest free entry is %0d", alloc_id, expected_free));
    end

    // The entry taken in the cycle that ends here
    if (alloc_valid) begin
      entries[int'(alloc_id)] = pending_entry;
      entries[int'(alloc_id)].alloc_cycle = cycle;
      entries[int'(alloc_id)].commit_after = cycle + (quick_data ? 2 : 1 + $urandom_range(30));
    end

    busy_entries = 0;
    for (int entry = 0; entry < WbEntries; entry++)
      busy_entries += (entries[entry].state != TbFree);
    if (busy_entries > peak_entries) peak_entries = busy_entries;
    if (alloc_want && !free) blocked_allocs++;
    if (alloc_valid) offered_allocs++;

    // Demand arrives at alloc_rate and waits, as a replayed pass would, until an entry is free
    if (alloc_valid) alloc_backlog--;
    if (steady_demand) begin
      alloc_phase += alloc_rate;
      if (alloc_phase >= 100) begin
        alloc_phase -= 100;
        alloc_backlog++;
      end
    end else if ($urandom_range(99) < alloc_rate) begin
      alloc_backlog++;
    end
    if (alloc_want && !alloc_valid) begin
      alloc_want <= 1'b1;
    end else if (alloc_backlog > 0) begin
      pending_entry.state = TbOpen;
      pending_entry.line = random_line_addr();
      pending_entry.data = random_line();
      pending_entry.notify = 1'($urandom);
      pending_entry.tracker = tracker_id_t'($urandom_range(TRACKERS - 1));
      pending_entry.dropping = ($urandom_range(99) < drop_share);
      pending_entry.beat_sent[0] = 1'b0;
      pending_entry.beat_sent[1] = 1'b0;
      pending_entry.from_array = !pending_entry.dropping && (quick_data || $urandom_range(1) == 0);
      pending_entry.claim_sent = 1'b0;
      pending_entry.claim_cycle = 0;
      pending_entry.race = !quick_data && pending_entry.from_array &&
          ($urandom_range(99) < race_share);
      pending_entry.stray_sent[0] = 1'b0;
      pending_entry.stray_sent[1] = 1'b0;
      pending_entry.commit_sent = 1'b0;
      pending_entry.slverr = ($urandom_range(99) < error_share);
      alloc_want <= 1'b1;
      alloc_next <= '{
          wb_id: '0,
          line_addr: pending_entry.line,
          notify: pending_entry.notify,
          tracker: pending_entry.tracker
      };
    end else begin
      alloc_want <= 1'b0;
    end

    // Port 0 carries array beats, only after the entry's claim; it holds its beat until ready.
    // Port 1 carries snoop beats at random and is never refused. A race entry first takes a
    // whole line of snoop data that must not be written, then its claim, then its commit before
    // any array beat. No snoop beat comes after the claim, because the slice never sends one.
    if (data_valid[0] && data_ready) begin
      entries[data_entry_q].beat_sent[data_beat_q] = 1'b1;
      data_valid[0] <= 1'b0;
      port0_pending = 1'b0;
    end
    if (data_valid[1]) data_valid[1] <= 1'b0;
    claim_valid <= 1'b0;
    begin
      int choices[$];
      for (int entry = 0; entry < WbEntries; entry++) begin
        bit strays_in;
        strays_in = entries[entry].stray_sent[0] && entries[entry].stray_sent[1];
        if (entries[entry].state == TbOpen && entries[entry].from_array &&
            !entries[entry].claim_sent && entries[entry].alloc_cycle < cycle &&
            (!entries[entry].race || strays_in)) begin
          choices.push_back(entry);
        end
      end
      if (choices.size() != 0 && (quick_data || $urandom_range(1) == 0)) begin
        int entry;
        entry = choices[$urandom_range(choices.size()-1)];
        claim_valid <= 1'b1;
        claim_id <= wb_id_t'(entry);
        entries[entry].claim_sent  = 1'b1;
        entries[entry].claim_cycle = cycle;
        if (entries[entry].race) begin
          entries[entry].commit_after = cycle + 1;
          races++;
        end
      end
    end
    for (int pass = 0; pass < 2; pass++) begin
      int choices[$];
      bit port_busy;
      port_busy = (pass == 0) ? port0_pending : 1'b0;
      if (!port_busy && (quick_data ? 1 : $urandom_range(2) == 0)) begin
        for (int entry = 0; entry < WbEntries; entry++) begin
          bit wants;
          if (pass == 0) begin
            wants = entries[entry].from_array && entries[entry].claim_sent &&
                entries[entry].claim_cycle < cycle && !(port0_pending && data_entry_q == entry) &&
                (!entries[entry].beat_sent[0] || !entries[entry].beat_sent[1]);
          end else if (entries[entry].race) begin
            wants = !entries[entry].claim_sent &&
                (!entries[entry].stray_sent[0] || !entries[entry].stray_sent[1]);
          end else begin
            wants = !entries[entry].from_array &&
                (!entries[entry].beat_sent[0] || !entries[entry].beat_sent[1]);
          end
          if (entries[entry].state inside {TbOpen, TbCommitted} && !entries[entry].dropping &&
              entries[entry].alloc_cycle < cycle && wants) begin
            choices.push_back(entry);
          end
        end
        if (choices.size() != 0) begin
          int entry;
          int beat;
          entry = choices[$urandom_range(choices.size()-1)];
          if (pass == 1 && entries[entry].race) begin
            beat = entries[entry].stray_sent[0] ? 1 : (entries[entry].stray_sent[1] ? 0 :
                $urandom_range(1));
            entries[entry].stray_sent[beat] = 1'b1;
            data_valid[1] <= 1'b1;
            data[1] <= '{
                wb_id: wb_id_t'(entry),
                beat: logic'(beat),
                data: ~entries[entry].data[beat*BeatW+:BeatW]
            };
          end else begin
            beat = entries[entry].beat_sent[0] ? 1 : (entries[entry].beat_sent[1] ? 0 :
                $urandom_range(1));
            if (pass == 0) begin
              data_valid[0] <= 1'b1;
              data[0] <= '{
                  wb_id: wb_id_t'(entry),
                  beat: logic'(beat),
                  data: entries[entry].data[beat*BeatW+:BeatW]
              };
              data_entry_q  = entry;
              data_beat_q   = beat;
              port0_pending = 1'b1;
            end else begin
              entries[entry].beat_sent[beat] = 1'b1;
              data_valid[1] <= 1'b1;
              data[1] <= '{
                  wb_id: wb_id_t'(entry),
                  beat: logic'(beat),
                  data: entries[entry].data[beat*BeatW+:BeatW]
              };
            end
          end
        end
      end
    end

    // Commit once the data is on its way, sometimes before the last beat; drop with no data
    commit_valid <= 1'b0;
    begin
      int choices[$];
      for (int entry = 0; entry < WbEntries; entry++) begin
        if (entries[entry].state == TbOpen && !entries[entry].commit_sent &&
            entries[entry].commit_after <= cycle &&
            (!entries[entry].from_array ||
             (entries[entry].claim_sent && entries[entry].claim_cycle < cycle))) begin
          choices.push_back(entry);
        end
      end
      if (choices.size() != 0) begin
        int entry;
        entry = choices[$urandom_range(choices.size()-1)];
        foreach (choices[index]) begin
          if (entries[choices[index]].race) entry = choices[index];
        end
        commit_valid <= 1'b1;
        commit_id <= wb_id_t'(entry);
        drop <= entries[entry].dropping;
        entries[entry].commit_sent = 1'b1;
        if (entries[entry].dropping) begin
          entries[entry].state  = TbReleasing;
          release_expect[entry] = 1;
          if (entries[entry].notify) begin
            done_expect[entry] = '{
                wb_id: wb_id_t'(entry),
                line_addr: entries[entry].line,
                notify: 1'b1,
                tracker: entries[entry].tracker,
                error: 1'b0
            };
          end
        end else begin
          entries[entry].state = TbCommitted;
          commit_order.push_back(entry);
        end
      end
    end
  endtask

  task automatic drive_reads();
    if (steady_demand) begin
      read_phase += read_rate;
      if (read_phase >= 100) begin
        read_phase -= 100;
        read_backlog++;
      end
    end else if ($urandom_range(99) < read_rate) begin
      read_backlog++;
    end
    if (mem_read_valid && mem_read_ready) begin
      mem_read_valid <= 1'b0;
    end else if (mem_read_valid) begin
      return;
    end
    if (free_trackers.size() != 0 && read_backlog > 0) begin
      read_backlog--;
      int tracker;
      free_trackers.shuffle();
      tracker = free_trackers.pop_front();
      reads[tracker].valid = 1'b1;
      reads[tracker].line = random_line_addr();
      reads[tracker].data = random_line();
      reads[tracker].sent = 0;
      reads[tracker].seen = 0;
      reads[tracker].ready_at = 1 << 30;
      for (int beat = 0; beat < 2; beat++) begin
        int pick;
        pick = $urandom_range(99);
        reads[tracker].resp[beat] = (pick < error_share / 2) ? AxiRespSlverr :
            (pick < error_share) ? 2'b11 : AxiRespOkay;
      end
      mem_read_valid <= 1'b1;
      mem_read <= '{tracker: tracker_id_t'(tracker), line_addr: reads[tracker].line};
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      data_valid <= '0;
      claim_valid <= 1'b0;
      commit_valid <= 1'b0;
      mem_read_valid <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      b_busy = 1'b0;
      r_busy = 1'b0;
      port0_pending = 1'b0;
      alloc_want <= 1'b0;
    end else begin
      check_release();
      check_reads();
      check_event();
      check_aw_w();
      drive_b();
      drive_ar_r();
      drive_writebacks();
      drive_reads();
      awready <= ($urandom_range(99) < ready_rate);
      wready <= ($urandom_range(99) < ready_rate);
      arready <= ($urandom_range(99) < ready_rate);
      line_ready <= ($urandom_range(99) < line_ready_rate);
    end
  end

  // ---------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic bit quiet();
    for (int entry = 0; entry < WbEntries; entry++) begin
      if (entries[entry].state != TbFree) return 1'b0;
    end
    return free_trackers.size() == TRACKERS && !mem_read_valid && !alloc_want && !commit_valid &&
        !claim_valid;
  endfunction

  task automatic drain(string phase);
    int waited = 0;
    alloc_rate = 0;
    read_rate = 0;
    alloc_backlog = 0;
    read_backlog = 0;
    while (!quiet() && waited < 6000) begin
      @(negedge clk);
      waited++;
    end
    wait_cycles(8);
    if (!quiet()) fail($sformatf("%s: traffic did not drain", phase));
    if (event_expect.size() != 0) begin
      fail($sformatf("%s: %0d expected error events missing", phase, event_expect.size()));
      event_expect.delete();
    end
    if (release_expect.size() != 0 || done_expect.size() != 0)
      fail($sformatf("%s: releases or wb_done missing", phase));
  endtask

  task automatic reset_reference();
    for (int entry = 0; entry < WbEntries; entry++) begin
      entries[entry].state = TbFree;
      entries[entry].offered_from = 0;
    end
    for (int tracker = 0; tracker < TRACKERS; tracker++) reads[tracker].valid = 1'b0;
    free_trackers.delete();
    for (int tracker = 0; tracker < TRACKERS; tracker++) free_trackers.push_back(tracker);
    commit_order.delete();
    aw_seen.delete();
    w_beats_of_head = 0;
    b_pending.delete();
    event_expect.delete();
    release_expect.delete();
    done_expect.delete();
    ar_order.delete();
  endtask

  initial begin
    int start_cycle, start_reads, start_writes;
    real read_rate_measured, write_rate_measured;
    errors = 0;
    cycle = 0;
    writes_done = 0;
    reads_done = 0;
    reordered_reads = 0;
    read_errors_seen = 0;
    data_valid = '0;
    data = '0;
    claim_valid = 1'b0;
    claim_id = '0;
    race_share = 0;
    races = 0;
    commit_valid = 1'b0;
    commit_id = '0;
    drop = 1'b0;
    mem_read_valid = 1'b0;
    mem_read = '0;
    line_ready = 1'b1;
    awready = 1'b1;
    wready = 1'b1;
    arready = 1'b1;
    bvalid = 1'b0;
    rvalid = 1'b0;
    b = '0;
    r = '0;
    w_beats_of_head = 0;
    quick_data = 1'b0;
    port0_pending = 1'b0;
    alloc_want = 1'b0;
    alloc_next = '0;
    alloc_backlog = 0;
    read_backlog = 0;
    alloc_phase = 0;
    read_phase = 0;
    steady_demand = 1'b0;
    reset_reference();

    wait_cycles(5);
    rst_n = 1'b1;

    // Random traffic with backpressure, drops, and SLVERR or DECERR on reads and writes
    for (int round = 0; round < 4; round++) begin
      alloc_rate = 30;
      read_rate = 30;
      ready_rate = 70;
      line_ready_rate = 70;
      drop_share = 15;
      error_share = 15;
      race_share = 25;
      min_latency = 5;
      max_latency = 120;
      wait_cycles(2000);
      drain($sformatf("random round %0d", round));
    end
    race_share = 0;
    $display(
        "random traffic: %0d writes, %0d reads, %0d reads returned out of order, %0d read errors",
        writes_done, reads_done, reordered_reads, read_errors_seen);
    if (reordered_reads == 0) fail("no read came back out of order");
    $display("claimed entries that held stray snoop data: %0d", races);
    if (races == 0) fail("no entry held snoop data when its array read claimed it");

    // Misses at 0.22 a cycle against a 150-cycle memory, a writeback with each
    alloc_rate = 22;
    read_rate = 22;
    ready_rate = 100;
    line_ready_rate = 90;
    drop_share = 0;
    error_share = 0;
    min_latency = 150;
    max_latency = 150;
    quick_data = 1'b1;
    steady_demand = 1'b1;
    wait_cycles(600);
    start_cycle = cycle;
    start_reads = reads_done;
    start_writes = writes_done;
    blocked_allocs = 0;
    offered_allocs = 0;
    peak_entries = 0;
    wait_cycles(5000);
    $display("writeback entries: %0d taken, %0d cycles with none free, peak %0d in use",
             offered_allocs, blocked_allocs, peak_entries);
    $display("demand still waiting at the end: %0d writebacks, %0d reads", alloc_backlog,
             read_backlog);
    read_rate_measured  = real'(reads_done - start_reads) / real'(cycle - start_cycle);
    write_rate_measured = real'(writes_done - start_writes) / real'(cycle - start_cycle);
    $display("150-cycle memory: %0.3f reads and %0.3f writebacks a cycle", read_rate_measured,
             write_rate_measured);
    if (read_rate_measured < 0.21 || write_rate_measured < 0.21 || alloc_backlog > 40 || read_backlog > 40) begin
      fail("0.22 misses a cycle with a writeback each not sustained");
    end
    quick_data = 1'b0;
    steady_demand = 1'b0;
    drain("throughput");

    // Reset in mid-traffic, then traffic again
    alloc_rate  = 40;
    read_rate   = 40;
    ready_rate  = 80;
    min_latency = 5;
    max_latency = 60;
    error_share = 10;
    drop_share  = 10;
    wait_cycles(400);
    rst_n = 1'b0;
    alloc_rate = 0;
    read_rate = 0;
    alloc_backlog = 0;
    read_backlog = 0;
    wait_cycles(3);
    reset_reference();
    rst_n = 1'b1;
    alloc_rate = 40;
    read_rate = 40;
    wait_cycles(1000);
    drain("after reset");

    if (errors == 0) begin
      $display("tb_wb_axi PASSED");
    end else begin
      $display("tb_wb_axi FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $error("watchdog: %0d cycles", MaxCycles);
    $finish;
  end

endmodule
