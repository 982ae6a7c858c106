// Writeback buffer and AXI4 master of one slice

// Each writeback entry holds a victim line's address and data from its allocation at T5 until the
// B response, and its line stays locked for that time. Committed entries write in commit order:
// an entry's AW goes out once both of its beats are in, and its two W beats follow. Reads use the
// tracker index as ARID and may come back in any order, one beat a cycle into the line buffers.

`include "smn_assert.svh"

module smn_wb_axi
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned TRACKERS = 48
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry allocation at T5
    output logic      free_o,
    output wb_id_t    alloc_id_o,
    input  logic      alloc_valid_i,
    input  wb_alloc_t alloc_i,

    // Line data: port 0 from the data array, port 1 from snoops
    input  logic     [1:0] wb_data_valid_i,
    input  wb_data_t [1:0] wb_data_i,
    output logic           wb_data_ready_o,

    // An array read for an entry was accepted; only the array's beats count from now on
    input logic   wb_claim_valid_i,
    input wb_id_t wb_claim_id_i,

    // Commit or drop from the tracker
    input logic   wb_commit_valid_i,
    input wb_id_t wb_commit_id_i,
    input logic   wb_drop_i,

    // Entry completion
    output logic     wb_done_valid_o,
    output wb_done_t wb_done_o,
    output logic     wb_release_valid_o,
    output wb_id_t   wb_release_id_o,

    // Memory reads for the trackers
    input  logic           mem_read_valid_i,
    input  mem_read_t      mem_read_i,
    output logic           mem_read_ready_o,
    output logic           linebuf_write_valid_o,
    output linebuf_write_t linebuf_write_o,
    input  logic           linebuf_write_ready_i,
    output logic           mem_read_done_valid_o,
    output mem_read_done_t mem_read_done_o,

    // AXI4 master
    output logic    m_axi_awvalid_o,
    input  logic    m_axi_awready_i,
    output axi_ax_t m_axi_aw_o,
    output logic    m_axi_wvalid_o,
    input  logic    m_axi_wready_i,
    output axi_w_t  m_axi_w_o,
    input  logic    m_axi_bvalid_i,
    output logic    m_axi_bready_o,
    input  axi_b_t  m_axi_b_i,
    output logic    m_axi_arvalid_o,
    input  logic    m_axi_arready_i,
    output axi_ax_t m_axi_ar_o,
    input  logic    m_axi_rvalid_i,
    output logic    m_axi_rready_o,
    input  axi_r_t  m_axi_r_i,

    // Memory read errors, and write errors on their own so that one of each can come a cycle
    output error_event_t error_event_o,
    output error_event_t write_error_event_o
);

  localparam int unsigned Entries = WbEntries;
  localparam int unsigned OrderPtrW = $clog2(Entries);
  localparam int unsigned OrderCountW = $clog2(Entries + 1);
  localparam int unsigned WBufferDepth = 4;
  localparam int unsigned WCountW = $clog2(WBufferDepth + 1);
  localparam logic [7:0] BurstLen = 8'(BeatsPerLine - 1);

  typedef enum logic [1:0] {
    EntryFree,
    EntryOpen,
    EntryQueued,
    EntrySent
  } entry_state_e;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic                last;
  } w_beat_t;

  function automatic axi_ax_t line_burst(axi_id_t id, line_addr_t line_addr);
    axi_ax_t burst;
    burst.id = id;
    burst.addr = {line_addr, {LineOffsetW{1'b0}}};
    burst.len = BurstLen;
    burst.size = AxiSize32Bytes;
    burst.burst = AxiBurstIncr;
    return burst;
  endfunction

  function automatic logic [OrderPtrW-1:0] step_order(logic [OrderPtrW-1:0] ptr);
    return (ptr == OrderPtrW'(Entries - 1)) ? '0 : ptr + 1'b1;
  endfunction

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------

  entry_state_e [Entries-1:0]      state_q;
  line_addr_t   [Entries-1:0]      line_q;
  logic         [Entries-1:0]      notify_q;
  tracker_id_t  [Entries-1:0]      tracker_q;
  logic         [Entries-1:0][1:0] beats_q;
  logic         [Entries-1:0]      claimed_q;

  logic drop_now, commit_now;
  logic     aw_handshake;
  logic     b_take;
  axi_b_t   b_head;
  logic     data_write;
  wb_data_t data_beat;
  logic     snoop_claimed;
  logic     snoop_write;

  assign drop_now   = wb_commit_valid_i && wb_drop_i;
  assign commit_now = wb_commit_valid_i && !wb_drop_i;

  // Snoop data cannot wait, so it takes the write port first. It never meets a claimed entry,
  // because a victim's array read waits until its snoop is done and the snoop engine drops
  // beats that come after a timeout. snoop_claimed is kept for the check below.
  always_comb begin
    snoop_claimed = wb_claim_valid_i && wb_claim_id_i == wb_data_i[1].wb_id;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (wb_data_i[1].wb_id == WbIdW'(entry) && claimed_q[entry]) begin
        snoop_claimed = 1'b1;
      end
    end
  end

  assign snoop_write = wb_data_valid_i[1];
  assign wb_data_ready_o = active_q && !wb_data_valid_i[1];
  assign data_write = snoop_write || (wb_data_valid_i[0] && wb_data_ready_o);
  assign data_beat = wb_data_valid_i[1] ? wb_data_i[1] : wb_data_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= {Entries{EntryFree}};
      beats_q   <= '0;
      claimed_q <= '0;
      notify_q  <= '0;
      tracker_q <= '0;
    end else begin
      if (alloc_valid_i) begin
        state_q[alloc_id_o]   <= EntryOpen;
        beats_q[alloc_id_o]   <= '0;
        claimed_q[alloc_id_o] <= 1'b0;
        notify_q[alloc_id_o]  <= alloc_i.notify;
        tracker_q[alloc_id_o] <= alloc_i.tracker;
      end
      if (data_write) begin
        beats_q[data_beat.wb_id][data_beat.beat] <= 1'b1;
      end
      if (wb_claim_valid_i) begin
        beats_q[wb_claim_id_i]   <= '0;
        claimed_q[wb_claim_id_i] <= 1'b1;
      end
      if (commit_now) begin
        state_q[wb_commit_id_i] <= EntryQueued;
      end
      if (drop_now) begin
        state_q[wb_commit_id_i] <= EntryFree;
      end
      if (aw_handshake) begin
        state_q[m_axi_aw_o.id] <= EntrySent;
      end
      if (b_take) begin
        state_q[b_head.id] <= EntryFree;
      end
    end
  end

  // Addresses are read only while the entry is in use
  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      line_q[alloc_id_o] <= alloc_i.line_addr;
    end
  end

  // The lowest free entry is offered a cycle ahead, so the tag pipe takes it without a search. An
  // entry freed by a drop or B is offered only from the cycle after its registered release leaves,
  // because the lock table must drop the entry's old line lock before the entry locks a new line.
  logic [Entries-1:0] free_now, free_next;
  logic [Entries-1:0] unused_free_onehot;
  logic [Entries-1:0] taken;
  wb_id_t free_index;
  logic free_any;
  logic free_q;
  wb_id_t alloc_id_q;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      free_now[entry] = (state_q[entry] == EntryFree);
      taken[entry] = alloc_valid_i && (alloc_id_o == WbIdW'(entry));
    end
  end

  assign free_next = free_now & ~taken;

  smn_lowest_one #(
      .N(Entries)
  ) u_free_entry (
      .in_i    (free_next),
      .onehot_o(unused_free_onehot),
      .index_o (free_index),
      .valid_o (free_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= 1'b1;
      alloc_id_q <= '0;
    end else begin
      free_q <= free_any;
      alloc_id_q <= free_index;
    end
  end

  assign free_o = free_q;
  assign alloc_id_o = alloc_id_q;

  // ---------------------------------------------------------------------
  // Line data
  // ---------------------------------------------------------------------

  logic                w_read;
  logic [     WbIdW:0] w_read_row;
  logic [AxiDataW-1:0] w_read_data;

  // Writes reach the macro from a register of their own. Snoop data is
  // matched to its entry in the snoop engine across the slice, so without
  // this stage the macro's write pins ended a long wire. A beat is read
  // back at the earliest two cycles after this register, once its AW has
  // gone out (see WriteBeforeRead).
  logic                write_valid_q;
  logic [     WbIdW:0] write_row_q;
  logic [   BeatW-1:0] write_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= data_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_write) begin
      write_row_q  <= {data_beat.wb_id, data_beat.beat};
      write_data_q <= data_beat.data;
    end
  end

  smn_ram_1r1w #(
      .WIDTH(BeatW),
      .DEPTH(Entries * BeatsPerLine)
  ) u_data (
      .clk_i  (clk_i),
      .we_i   (write_valid_q),
      .waddr_i(write_row_q),
      .wdata_i(write_data_q),
      .re_i   (w_read),
      .raddr_i(w_read_row),
      .rdata_o(w_read_data)
  );

  // ---------------------------------------------------------------------
  // Write order: AW in commit order, W after its AW
  // ---------------------------------------------------------------------

  wb_id_t [Entries-1:0] order_q;
  logic [OrderPtrW-1:0] order_tail_q, aw_ptr_q, w_ptr_q;
  logic [OrderCountW-1:0] order_count_q, queued_count_q, w_count_q;
  wb_id_t aw_entry, w_entry;
  logic       [1:0] aw_beats;
  line_addr_t       aw_line;
  logic             aw_load;
  logic             awvalid_q;
  axi_ax_t          aw_q;
  logic             w_beat_q;
  logic w_inflight_q, w_inflight_last_q;
  logic w_done;

  logic w_push, w_pop, w_full, w_empty;
  w_beat_t w_push_beat, w_head;
  logic [WCountW-1:0] w_count;

  assign aw_load = (queued_count_q != '0) && (aw_beats == 2'b11) && (!awvalid_q || m_axi_awready_i);
  assign aw_handshake = awvalid_q && m_axi_awready_i;

  assign w_read = (w_count_q != '0) && (32'(w_count) + 32'(w_inflight_q) < WBufferDepth);
  assign w_read_row = {w_entry, w_beat_q};
  assign w_done = w_read && w_beat_q;

  always_ff @(posedge clk_i) begin
    if (commit_now) begin
      order_q[order_tail_q] <= wb_commit_id_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_tail_q <= '0;
      aw_ptr_q <= '0;
      w_ptr_q <= '0;
      order_count_q <= '0;
      queued_count_q <= '0;
      w_count_q <= '0;
      awvalid_q <= 1'b0;
      aw_q <= '0;
      w_beat_q <= 1'b0;
      w_inflight_q <= 1'b0;
      w_inflight_last_q <= 1'b0;
    end else begin
      if (commit_now) begin
        order_tail_q <= step_order(order_tail_q);
      end
      order_count_q  <= order_count_q + OrderCountW'(commit_now) - OrderCountW'(w_done);
      queued_count_q <= queued_count_q + OrderCountW'(commit_now) - OrderCountW'(aw_load);

      if (aw_load) begin
        awvalid_q <= 1'b1;
        aw_q <= line_burst(aw_entry, aw_line);
        aw_ptr_q <= step_order(aw_ptr_q);
      end else if (aw_handshake) begin
        awvalid_q <= 1'b0;
      end

      w_count_q <= w_count_q + OrderCountW'(aw_handshake) - OrderCountW'(w_done);
      if (w_read) begin
        w_beat_q <= !w_beat_q;
      end
      if (w_done) begin
        w_ptr_q <= step_order(w_ptr_q);
      end
      w_inflight_q <= w_read;
      w_inflight_last_q <= w_beat_q;
    end
  end

  assign m_axi_awvalid_o = awvalid_q;
  assign m_axi_aw_o = aw_q;

  assign w_push = w_inflight_q;
  assign w_push_beat.data = w_read_data;
  assign w_push_beat.last = w_inflight_last_q;

  smn_fifo #(
      .T    (w_beat_t),
      .DEPTH(WBufferDepth)
  ) u_w_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (w_push),
      .data_i (w_push_beat),
      .full_o (w_full),
      .pop_i  (w_pop),
      .data_o (w_head),
      .empty_o(w_empty),
      .count_o(w_count)
  );

  // W leaves from a register of its own, so the buffer's read mux does not reach the port
  logic    w_out_valid_q;
  w_beat_t w_out_q;

  assign w_pop = !w_empty && (!w_out_valid_q || m_axi_wready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_out_valid_q <= 1'b0;
    end else if (!w_out_valid_q || m_axi_wready_i) begin
      w_out_valid_q <= !w_empty;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_pop) begin
      w_out_q <= w_head;
    end
  end

  assign m_axi_wvalid_o = w_out_valid_q;
  assign m_axi_w_o.data = w_out_q.data;
  assign m_axi_w_o.strb = '1;
  assign m_axi_w_o.last = w_out_q.last;

  // ---------------------------------------------------------------------
  // B responses; a drop in the same cycle goes first
  // ---------------------------------------------------------------------

  logic b_full, b_empty;
  logic read_error_now;
  logic [1:0] unused_b_count;

  smn_fifo #(
      .T    (axi_b_t),
      .DEPTH(2)
  ) u_b_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (m_axi_bvalid_i && m_axi_bready_o),
      .data_i (m_axi_b_i),
      .full_o (b_full),
      .pop_i  (b_take),
      .data_o (b_head),
      .empty_o(b_empty),
      .count_o(unused_b_count)
  );

  assign m_axi_bready_o = active_q && !b_full;
  assign b_take = !b_empty && !drop_now && !read_error_now;

  // ---------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------

  logic ar_full, ar_empty;
  logic [1:0] unused_ar_count, unused_r_count;
  mem_read_t ar_head;
  logic r_full, r_empty, r_take;
  axi_r_t      r_head;
  tracker_id_t r_tracker;
  logic        r_beat;
  logic        r_error;
  logic        r_error_before;
  line_addr_t  r_line;
  logic read_done_now, read_failed;
  line_addr_t [TRACKERS-1:0] read_line_q;
  logic       [TRACKERS-1:0] read_busy_q;
  logic       [TRACKERS-1:0] read_beat_q;
  logic       [TRACKERS-1:0] read_error_q;

  assign mem_read_ready_o = active_q && !ar_full;

  smn_fifo #(
      .T    (mem_read_t),
      .DEPTH(2)
  ) u_ar_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (mem_read_valid_i && mem_read_ready_o),
      .data_i (mem_read_i),
      .full_o (ar_full),
      .pop_i  (m_axi_arvalid_o && m_axi_arready_i),
      .data_o (ar_head),
      .empty_o(ar_empty),
      .count_o(unused_ar_count)
  );

  assign m_axi_arvalid_o = !ar_empty;
  assign m_axi_ar_o = line_burst(ar_head.tracker, ar_head.line_addr);

  always_ff @(posedge clk_i) begin
    if (mem_read_valid_i && mem_read_ready_o) begin
      read_line_q[mem_read_i.tracker] <= mem_read_i.line_addr;
    end
  end

  smn_fifo #(
      .T    (axi_r_t),
      .DEPTH(2)
  ) u_r_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (m_axi_rvalid_i && m_axi_rready_o),
      .data_i (m_axi_r_i),
      .full_o (r_full),
      .pop_i  (r_take),
      .data_o (r_head),
      .empty_o(r_empty),
      .count_o(unused_r_count)
  );

  // The line buffer port may be busy for a cycle; the two-entry buffer then drops rready
  assign m_axi_rready_o = active_q && !r_full;
  assign r_tracker = tracker_id_t'(r_head.id);
  assign r_error = r_head.resp[1];
  assign r_take = !r_empty && linebuf_write_ready_i;
  assign read_done_now = r_take && r_beat;
  assign read_failed = r_error_before || r_error;

  // Tracker-indexed reads; an ID past the last tracker reads as zero
  always_comb begin
    r_beat = 1'b0;
    r_error_before = 1'b0;
    r_line = '0;
    for (int unsigned tracker = 0; tracker < TRACKERS; tracker++) begin
      if (r_tracker == TrackerIdW'(tracker)) begin
        r_beat = read_beat_q[tracker];
        r_error_before = read_error_q[tracker];
        r_line = read_line_q[tracker];
      end
    end
  end
  assign read_error_now = read_done_now && read_failed;

  assign linebuf_write_valid_o = !r_empty;
  assign linebuf_write_o.tracker = r_tracker;
  assign linebuf_write_o.beat = r_beat;
  assign linebuf_write_o.data = r_head.data;
  assign linebuf_write_o.error = r_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q  <= '0;
      read_beat_q  <= '0;
      read_error_q <= '0;
    end else begin
      if (mem_read_valid_i && mem_read_ready_o) begin
        read_busy_q[mem_read_i.tracker]  <= 1'b1;
        read_beat_q[mem_read_i.tracker]  <= 1'b0;
        read_error_q[mem_read_i.tracker] <= 1'b0;
      end
      if (r_take) begin
        read_beat_q[r_tracker]  <= !r_beat;
        read_error_q[r_tracker] <= r_error;
      end
      if (read_done_now) begin
        read_busy_q[r_tracker] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Registered completions and error events
  // ---------------------------------------------------------------------

  logic           release_valid_q;
  wb_id_t         release_id_q;
  logic           done_valid_q;
  wb_done_t       done_q;
  logic           read_done_valid_q;
  mem_read_done_t read_done_q;
  error_event_t   error_event_q;
  error_event_t   write_error_event_q;
  wb_id_t         finished_entry;
  logic           finished_notify;
  tracker_id_t    finished_tracker;
  line_addr_t     finished_line;
  line_addr_t     b_line;

  assign finished_entry = drop_now ? wb_commit_id_i : b_head.id;

  // Entry-indexed reads; an ID past the last entry reads as zero
  always_comb begin
    aw_entry = '0;
    w_entry  = '0;
    for (int unsigned slot = 0; slot < Entries; slot++) begin
      if (aw_ptr_q == OrderPtrW'(slot)) begin
        aw_entry = order_q[slot];
      end
      if (w_ptr_q == OrderPtrW'(slot)) begin
        w_entry = order_q[slot];
      end
    end
  end

  always_comb begin
    aw_beats = '0;
    aw_line = '0;
    finished_notify = 1'b0;
    finished_tracker = '0;
    finished_line = '0;
    b_line = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (aw_entry == WbIdW'(entry)) begin
        aw_beats = beats_q[entry];
        aw_line  = line_q[entry];
      end
      if (finished_entry == WbIdW'(entry)) begin
        finished_notify = notify_q[entry];
        finished_tracker = tracker_q[entry];
        finished_line = line_q[entry];
      end
      if (b_head.id == WbIdW'(entry)) begin
        b_line = line_q[entry];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_id_q <= '0;
      done_valid_q <= 1'b0;
      done_q <= '0;
      read_done_valid_q <= 1'b0;
      read_done_q <= '0;
      error_event_q <= '0;
      write_error_event_q <= '0;
    end else begin
      release_valid_q <= drop_now || b_take;
      release_id_q <= finished_entry;

      done_valid_q <= (drop_now || b_take) && finished_notify;
      done_q.wb_id <= finished_entry;
      done_q.line_addr <= finished_line;
      done_q.notify <= finished_notify;
      done_q.tracker <= finished_tracker;
      done_q.error <= !drop_now && b_head.resp[1];

      read_done_valid_q <= read_done_now;
      read_done_q.tracker <= r_tracker;
      read_done_q.error <= read_failed;

      error_event_q <= '0;
      if (read_error_now) begin
        error_event_q.valid <= 1'b1;
        error_event_q.kind <= EvAxiRead;
        error_event_q.line_addr <= r_line;
      end
      write_error_event_q <= '0;
      if (b_take && b_head.resp[1]) begin
        write_error_event_q.valid <= 1'b1;
        write_error_event_q.kind <= EvAxiWrite;
        write_error_event_q.line_addr <= b_line;
      end
    end
  end

  assign wb_release_valid_o = release_valid_q;
  assign wb_release_id_o = release_id_q;
  assign wb_done_valid_o = done_valid_q;
  assign wb_done_o = done_q;
  assign mem_read_done_valid_o = read_done_valid_q;
  assign mem_read_done_o = read_done_q;
  assign error_event_o = error_event_q;
  assign write_error_event_o = write_error_event_q;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  `SMN_ASSERT(AllocWhenFree, alloc_valid_i |-> free_o && alloc_i.wb_id == alloc_id_o)
  `SMN_ASSERT(AllocEntryFree, alloc_valid_i |-> state_q[alloc_id_o] == EntryFree)
  `SMN_ASSERT(AllocAfterRelease, alloc_valid_i |-> !(release_valid_q && release_id_q == alloc_id_o))
  `SMN_ASSERT(DataToLiveEntry,
              data_write |-> state_q[data_beat.wb_id] inside {EntryOpen, EntryQueued})
  `SMN_ASSERT(ClaimOpenEntry, wb_claim_valid_i |-> state_q[wb_claim_id_i] == EntryOpen)
  `SMN_ASSERT(ClaimIdInRange, wb_claim_valid_i |-> 32'(wb_claim_id_i) < Entries)
  `SMN_ASSERT(ClaimNotWithAlloc, wb_claim_valid_i && alloc_valid_i |-> wb_claim_id_i != alloc_id_o)
  `SMN_ASSERT(SnoopDataBeforeClaim, wb_data_valid_i[1] |-> !snoop_claimed)
  `SMN_ASSERT(ArrayDataClaimed, wb_data_valid_i[0] |-> claimed_q[wb_data_i[0].wb_id])
  `SMN_ASSERT(DataBeforeAw, data_write |-> !(aw_load && aw_entry == data_beat.wb_id))
  `SMN_ASSERT(WriteBeforeRead, w_read |-> !(write_valid_q && write_row_q == w_read_row))
  `SMN_ASSERT(CommitOpenEntry, wb_commit_valid_i |-> state_q[wb_commit_id_i] == EntryOpen)
  `SMN_ASSERT(CommitIdInRange, wb_commit_valid_i |-> 32'(wb_commit_id_i) < Entries)
  `SMN_ASSERT(OrderNoOverflow, 32'(order_count_q) <= Entries)
  `SMN_ASSERT(WBufferNoOverflow, w_push |-> !w_full || w_pop)
  `SMN_ASSERT(AwStable, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                        (m_axi_aw_o))
  `SMN_ASSERT(WStable, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable(m_axi_w_o))
  `SMN_ASSERT(ArStable, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable
                        (m_axi_ar_o))
  `SMN_ASSERT(BInputStable, m_axi_bvalid_i && !m_axi_bready_o |=> m_axi_bvalid_i && $stable
                            (m_axi_b_i))
  `SMN_ASSERT(RInputStable, m_axi_rvalid_i && !m_axi_rready_o |=> m_axi_rvalid_i && $stable
                            (m_axi_r_i))
  `SMN_ASSERT(
      BForSentEntry,
      m_axi_bvalid_i |-> 32'(m_axi_b_i.id) < Entries && state_q[m_axi_b_i.id[WbIdW-1:0]] == EntrySent)
  `SMN_ASSERT(BNotExclusive, !b_empty |-> b_head.resp != 2'b01)
  `SMN_ASSERT(RForBusyRead, !r_empty |-> 32'(r_head.id) < TRACKERS && read_busy_q[r_tracker])
  `SMN_ASSERT(RNotExclusive, !r_empty |-> r_head.resp != 2'b01)
  `SMN_ASSERT(RLastOnBeatOne, !r_empty |-> r_head.last == r_beat)
  `SMN_ASSERT(OneReadPerTracker,
              mem_read_valid_i && mem_read_ready_o |-> !read_busy_q[mem_read_i.tracker])
  `SMN_ASSERT(ReadTrackerInRange, mem_read_valid_i |-> 32'(mem_read_i.tracker) < TRACKERS)
  `SMN_ASSERT(MemReadStable, mem_read_valid_i && !mem_read_ready_o |=> mem_read_valid_i && $stable
                             (mem_read_i))
  `SMN_ASSERT(LinebufStable,
              linebuf_write_valid_o && !linebuf_write_ready_i |=> linebuf_write_valid_o && $stable
              (linebuf_write_o))
  `SMN_ASSERT(WDataStable, wb_data_valid_i[0] && !wb_data_ready_o |=> wb_data_valid_i[0] && $stable
                           (wb_data_i[0]))
  `SMN_ASSERT_KNOWN(AllocValidKnown, alloc_valid_i)
  `SMN_ASSERT_VALID_KNOWN(AllocKnown, alloc_valid_i, alloc_i)
  `SMN_ASSERT_KNOWN(DataValidKnown, wb_data_valid_i)
  `SMN_ASSERT_KNOWN(CommitValidKnown, wb_commit_valid_i)
  `SMN_ASSERT_KNOWN(ClaimValidKnown, wb_claim_valid_i)
  `SMN_ASSERT_VALID_KNOWN(ClaimKnown, wb_claim_valid_i, wb_claim_id_i)
  `SMN_ASSERT_KNOWN(AxiValidKnown, {m_axi_bvalid_i, m_axi_rvalid_i, m_axi_awready_i,
                                    m_axi_wready_i, m_axi_arready_i})
  `SMN_ASSERT_VALID_KNOWN(BKnown, m_axi_bvalid_i, m_axi_b_i)
  `SMN_ASSERT_VALID_KNOWN(RKnown, m_axi_rvalid_i, m_axi_r_i)
  `SMN_ASSERT_VALID_KNOWN(AwKnown, m_axi_awvalid_o, m_axi_aw_o)
  `SMN_ASSERT_VALID_KNOWN(WKnown, m_axi_wvalid_o, m_axi_w_o)
  `SMN_ASSERT_VALID_KNOWN(ArKnown, m_axi_arvalid_o, m_axi_ar_o)
  `SMN_COVER(DropMeetsB, drop_now && !b_empty)
  `SMN_COVER(ReadErrorMeetsB, read_error_now && !b_empty)
  `SMN_COVER(LinebufBusy, linebuf_write_valid_o && !linebuf_write_ready_i)
  `SMN_COVER(SnoopAndArrayData, wb_data_valid_i == 2'b11)
  `SMN_COVER(ClaimClearsBeats, wb_claim_valid_i && beats_q[wb_claim_id_i] != '0)

endmodule
