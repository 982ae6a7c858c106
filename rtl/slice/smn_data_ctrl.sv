// Data array controller: four single-port banks of SECDED-coded line beats and their sinks

// Hits, tracker reads and line writes queue per bank, and each bank starts one two-beat line
// operation whenever the sink it needs is free. A sink (response queue, line buffer port,
// writeback port) takes one beat a cycle, so per sink at most one operation starts every other
// cycle, round robin among the banks. Read beats are corrected in the sink stage, one cycle after
// the RAM access, and uncorrectable beats go on with their error flag. Space in the response queue
// and in each bank's hit queue is reserved READ_LEAD cycles ahead through read_ready_o[0], and a
// hit from the tag pipe is taken in the cycle it arrives.

`include "smn_assert.svh"

module smn_data_ctrl
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned SETS = 2048,
    parameter int unsigned TRACKERS = 48,
    parameter int unsigned SLICE_INDEX = 0,
    parameter int unsigned READ_LEAD = 4,
    parameter int unsigned AGENT_LINES = 8,
    localparam int unsigned RoomW = $clog2(AGENT_LINES + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Reads: port 0 from the tag pipe at T4, port 1 from the trackers
    input  logic       [1:0] read_valid_i,
    input  data_read_t [1:0] read_i,
    output logic       [1:0] read_ready_o,

    // Line writes from the trackers
    input  logic               write_valid_i,
    input  data_write_t        write_i,
    input  logic        [63:0] write_old_value_i,
    output logic               write_ready_o,
    output logic               write_done_valid_o,
    output tracker_id_t        write_done_tracker_o,

    // Requests admitted and retired, for the response lines of their agents
    input logic           alloc_valid_i,
    input tracker_alloc_t alloc_i,
    input logic           release_valid_i,
    input lock_release_t  release_i,

    // Response queue toward the router, and each agent's room below AGENT_LINES lines
    output logic        [NumAgents-1:0][RoomW-1:0] rdat_agent_room_o,
    output agent_vec_t                             rdat_pending_o,
    input  grant_t                                 rdat_grant_i,
    output logic                                   rdat_valid_o,
    output slice_rdat_t                            rdat_o,

    // Beat 0 of a line entered the response queue, for the CompAck wait
    output logic         rdat_queued_valid_o,
    output rdat_header_t rdat_queued_o,

    // Line buffer and writeback ports
    output logic           linebuf_write_valid_o,
    output linebuf_write_t linebuf_write_o,
    input  logic           linebuf_write_ready_i,
    output logic           wb_data_valid_o,
    output wb_data_t       wb_data_o,
    input  logic           wb_data_ready_i,
    output logic           wb_claim_valid_o,
    output wb_id_t         wb_claim_id_o,

    // Monitor
    input  slice_inject_t inject_i,
    output error_event_t  error_event_o
);

  localparam int unsigned Banks = DataBanks;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned WordW = 64;
  localparam int unsigned WordCodeW = 72;
  localparam int unsigned Words = BeatW / WordW;
  localparam int unsigned BeatCodeW = Words * WordCodeW;

  localparam int unsigned RespLines = 48;
  localparam int unsigned HitDepth = 8;
  localparam int unsigned ReadDepth = 2;
  localparam int unsigned WriteDepth = 2;
  localparam int unsigned WriteWaitLimit = 2;
  localparam int unsigned PortDepth = 4;
  localparam int unsigned EventDepth = 8;

  localparam int unsigned Sinks = 3;
  localparam int unsigned ToResponse = 0;
  localparam int unsigned ToLine = 1;
  localparam int unsigned ToWriteback = 2;

  localparam int unsigned CreditW = $clog2(RespLines + 1);
  localparam int unsigned SlotW = $clog2(RespLines);
  localparam int unsigned HitCountW = $clog2(HitDepth + 1);
  localparam int unsigned EventCountW = $clog2(EventDepth + 1);

  function automatic logic [BankW-1:0] bank_of(logic [BankW-1:0] set_low,
                                               logic [BankW-1:0] way_low);
    return set_low ^ way_low;
  endfunction

  function automatic beat_t data_bits(logic [BeatCodeW-1:0] code);
    beat_t data;
    for (int unsigned word = 0; word < Words; word++) begin
      data[word*WordW+:WordW] = code[word*WordCodeW+:WordW];
    end
    return data;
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
  // Acceptance and reservations
  // ---------------------------------------------------------------------

  logic [CreditW-1:0]                response_credit;
  logic [  Banks-1:0][HitCountW-1:0] hit_free;
  logic [Banks-1:0] read_full, write_full;
  logic [Banks-1:0] bank_hit_valid, bank_read_push, bank_write_push;
  logic [BankW-1:0] hit_bank, read_bank, write_bank;
  logic hits_have_room;
  logic read_room, write_room;
  logic read_responds;
  logic read_accept, write_accept;
  logic        [      2:0] reserve_valid;
  agent_id_t   [      2:0] reserve_agent;
  tracker_id_t [      2:0] reserve_tracker;
  logic                    scrub_push;
  logic        [BankW-1:0] scrub_bank;

  assign hit_bank = bank_of(read_i[0].set[BankW-1:0], read_i[0].way[BankW-1:0]);
  assign read_bank = bank_of(read_i[1].set[BankW-1:0], read_i[1].way[BankW-1:0]);
  assign write_bank = bank_of(write_i.set[BankW-1:0], write_i.way[BankW-1:0]);
  assign read_responds = (read_i[1].dest == DestResponse);

  always_comb begin
    hits_have_room = 1'b1;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (hit_free[bank] <= HitCountW'(READ_LEAD)) begin
        hits_have_room = 1'b0;
      end
    end
  end

  // Each hit takes one line and one hit-queue place. Up to READ_LEAD passes issued earlier may
  // still bring a read, so we raise read_ready_o[0] only while READ_LEAD + 1 of each are free,
  // and the other two sources keep that headroom after their own reservations.
  assign read_ready_o[0] = active_q && hits_have_room && (response_credit > CreditW'(READ_LEAD));

  // The senders' payload registers are not reset, so the payload-dependent terms of the other
  // two readies count only behind their valid. An idle port reads as ready.
  assign read_room = !read_full[read_bank] &&
      (!read_responds || response_credit > CreditW'(READ_LEAD + 2));
  assign write_room = !write_full[write_bank] &&
      (!write_i.respond || response_credit > CreditW'(READ_LEAD + 1));
  assign read_ready_o[1] = active_q && (!read_valid_i[1] || read_room);
  assign write_ready_o = active_q && !scrub_push && (!write_valid_i || write_room);

  assign read_accept = read_valid_i[1] && read_ready_o[1];
  assign write_accept = write_valid_i && write_ready_o;
  assign reserve_valid = {
    write_accept && write_i.respond, read_accept && read_responds, read_valid_i[0]
  };
  assign reserve_agent = {write_i.header.agent, read_i[1].header.agent, read_i[0].header.agent};
  assign reserve_tracker = {write_i.tracker, read_i[1].tracker, read_i[0].tracker};

  // Requests that can return data, counted for the agent that gets it
  logic      admit_valid;
  agent_id_t admit_agent;
  logic      unused_request_fields;

  assign unused_request_fields = ^{alloc_i, release_i};

  always_comb begin
    admit_valid = alloc_valid_i && !alloc_i.maint;
    admit_agent = alloc_i.request.agent;
    case (alloc_i.request.req.opcode)
      OpReadShared, OpReadUnique, OpCleanUnique, OpReadOnce, OpAtomic: ;
      OpWriteStash: admit_agent = agent_id_t'(alloc_i.request.req.stash_target);
      default: admit_valid = 1'b0;
    endcase
  end

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_hit_valid[bank] = read_valid_i[0] && (hit_bank == BankW'(bank));
      bank_read_push[bank] = read_accept && (read_bank == BankW'(bank));
      bank_write_push[bank] = (write_accept && (write_bank == BankW'(bank))) ||
          (scrub_push && (scrub_bank == BankW'(bank)));
    end
  end

  // ---------------------------------------------------------------------
  // Write encoding and fault injection
  // ---------------------------------------------------------------------

  line_t                            scrub_line;
  set_t                             scrub_set;
  way_t                             scrub_way;
  tracker_id_t                      scrub_tracker;
  logic        [1:0][BeatCodeW-1:0] write_code;
  data_flip_t                       write_flip;
  data_read_t                       write_info;
  logic write_array, write_respond, write_error;
  logic [WordW-1:0] write_old_value;

  smn_data_encode u_encode (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .inject_i         (inject_i),
      .write_i          (write_i),
      .write_old_value_i(write_old_value_i),
      .write_accept_i   (write_accept),
      .scrub_push_i     (scrub_push),
      .scrub_line_i     (scrub_line),
      .scrub_set_i      (scrub_set),
      .scrub_way_i      (scrub_way),
      .scrub_tracker_i  (scrub_tracker),
      .write_code_o     (write_code),
      .write_flip_o     (write_flip),
      .write_info_o     (write_info),
      .write_array_o    (write_array),
      .write_respond_o  (write_respond),
      .write_error_o    (write_error),
      .write_old_value_o(write_old_value)
  );

  // ---------------------------------------------------------------------
  // Banks and sink arbitration
  // ---------------------------------------------------------------------

  logic [Sinks-1:0] sink_free;
  logic line_ok, scrub_ok, writeback_ok;
  logic        [Banks-1:0][    Sinks-1:0]                sink_request;
  logic        [Sinks-1:0][    Banks-1:0]                sink_request_by_sink;
  logic        [Sinks-1:0][    Banks-1:0]                sink_grant_by_sink;
  logic        [Sinks-1:0][    BankW-1:0]                sink_grant_index;
  logic        [Sinks-1:0]                               sink_grant_valid;
  logic        [Banks-1:0]                               bank_grant;
  logic        [Banks-1:0]                               bank_issue;
  data_read_t  [Banks-1:0]                               bank_op;
  logic        [Banks-1:0]                               bank_write;
  logic        [Banks-1:0][BeatCodeW-1:0]                bank_rdata;
  logic        [Banks-1:0][          1:0][BeatCodeW-1:0] bank_head_code;
  logic        [Banks-1:0]                               bank_head_error;
  logic        [Banks-1:0][    WordW-1:0]                bank_head_old_value;
  logic        [Banks-1:0]                               bank_done;
  tracker_id_t [Banks-1:0]                               bank_done_tracker;
  logic        [Banks-1:0]                               bank_done_clear;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    smn_data_bank #(
        .SETS            (SETS),
        .HIT_DEPTH       (HitDepth),
        .READ_DEPTH      (ReadDepth),
        .WRITE_DEPTH     (WriteDepth),
        .WRITE_WAIT_LIMIT(WriteWaitLimit),
        .BEAT_CODE_W     (BeatCodeW)
    ) u_bank (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .hit_valid_i           (bank_hit_valid[bank]),
        .hit_i                 (read_i[0]),
        .hit_free_o            (hit_free[bank]),
        .read_push_i           (bank_read_push[bank]),
        .read_i                (read_i[1]),
        .read_full_o           (read_full[bank]),
        .write_push_i          (bank_write_push[bank]),
        .write_info_i          (write_info),
        .write_array_i         (write_array),
        .write_respond_i       (write_respond),
        .write_error_i         (write_error),
        .write_code_i          (write_code),
        .write_flip_i          (write_flip),
        .write_old_value_i     (write_old_value),
        .write_full_o          (write_full[bank]),
        .write_head_code_o     (bank_head_code[bank]),
        .write_head_error_o    (bank_head_error[bank]),
        .write_head_old_value_o(bank_head_old_value[bank]),
        .response_ok_i         (sink_free[ToResponse]),
        .line_ok_i             (line_ok),
        .scrub_ok_i            (scrub_ok),
        .writeback_ok_i        (writeback_ok),
        .sink_request_o        (sink_request[bank]),
        .sink_grant_i          (bank_grant[bank]),
        .issue_o               (bank_issue[bank]),
        .issue_op_o            (bank_op[bank]),
        .issue_write_o         (bank_write[bank]),
        .rdata_o               (bank_rdata[bank]),
        .done_valid_o          (bank_done[bank]),
        .done_tracker_o        (bank_done_tracker[bank]),
        .done_clear_i          (bank_done_clear[bank])
    );
  end

  always_comb begin
    for (int unsigned sink = 0; sink < Sinks; sink++) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        sink_request_by_sink[sink][bank] = sink_request[bank][sink];
      end
    end
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_grant[bank] = 1'b0;
      for (int unsigned sink = 0; sink < Sinks; sink++) begin
        bank_grant[bank] |= sink_grant_by_sink[sink][bank];
      end
    end
  end

  for (genvar sink = 0; sink < Sinks; sink++) begin : g_sink_arb
    smn_rr_arb #(
        .N(Banks)
    ) u_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (sink_request_by_sink[sink]),
        .advance_i    (1'b1),
        .grant_o      (sink_grant_by_sink[sink]),
        .grant_index_o(sink_grant_index[sink]),
        .valid_o      (sink_grant_valid[sink])
    );
  end

  // ---------------------------------------------------------------------
  // Sink stage: one beat a cycle per sink, decoded and corrected
  // ---------------------------------------------------------------------

  // Beats as they leave the RAM, one cycle before the decoder
  logic       [Sinks-1:0]                read_valid_q;
  logic       [Sinks-1:0]                read_beat_q;
  logic       [Sinks-1:0][    BankW-1:0] read_bank_q;
  data_read_t [Sinks-1:0]                read_op_q;
  logic                                  read_write_q;
  logic                                  read_write_error_q;
  logic       [SlotW-1:0]                read_slot_q;

  logic       [Sinks-1:0]                sink_valid_q;
  logic       [Sinks-1:0]                sink_beat_q;
  data_read_t [Sinks-1:0]                sink_op_q;
  logic                                  sink_write_q;
  logic                                  sink_write_error_q;
  logic       [SlotW-1:0]                sink_slot_q;
  logic       [Sinks-1:0][BeatCodeW-1:0] sink_code_q;
  beat_t                                 sink_raw_q;
  beat_t      [      1:0]                response_raw_q;
  logic       [SlotW-1:0]                alloc_slot;

  // Operations started in the previous cycle, whose beats are in the RAM's input register
  logic       [Sinks-1:0]                early_valid_q;
  logic       [Sinks-1:0][    BankW-1:0] early_bank_q;
  data_read_t [Sinks-1:0]                early_op_q;
  logic                                  early_write_q;
  logic                                  early_write_error_q;
  logic       [SlotW-1:0]                early_slot_q;

  logic       [Sinks-1:0]                sink_start;
  data_read_t [Sinks-1:0]                start_op;
  logic                                  start_write;

  beat_t      [Sinks-1:0]                sink_data;
  logic       [Sinks-1:0][    Words-1:0] sink_corrected;
  logic       [Sinks-1:0][    Words-1:0] sink_uncorrectable;
  logic       [Sinks-1:0]                sink_any_corrected;
  logic       [Sinks-1:0]                sink_any_uncorrectable;

  always_comb begin
    for (int unsigned sink = 0; sink < Sinks; sink++) begin
      sink_start[sink] = sink_grant_valid[sink] && bank_issue[sink_grant_index[sink]];
      start_op[sink]   = bank_op[sink_grant_index[sink]];
    end
    start_write = bank_write[sink_grant_index[ToResponse]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_valid_q <= '0;
      early_bank_q <= '0;
      early_write_q <= 1'b0;
      early_write_error_q <= 1'b0;
      early_slot_q <= '0;
      read_valid_q <= '0;
      read_beat_q <= '0;
      read_bank_q <= '0;
      read_write_q <= 1'b0;
      read_write_error_q <= 1'b0;
      read_slot_q <= '0;
      sink_valid_q <= '0;
      sink_beat_q <= '0;
      sink_write_q <= 1'b0;
      sink_write_error_q <= 1'b0;
      sink_slot_q <= '0;
    end else begin
      early_valid_q <= sink_start;
      for (int unsigned sink = 0; sink < Sinks; sink++) begin
        if (sink_start[sink]) begin
          early_bank_q[sink] <= sink_grant_index[sink];
        end
        if (early_valid_q[sink]) begin
          read_valid_q[sink] <= 1'b1;
          read_beat_q[sink]  <= 1'b0;
          read_bank_q[sink]  <= early_bank_q[sink];
        end else if (read_valid_q[sink] && !read_beat_q[sink]) begin
          read_beat_q[sink] <= 1'b1;
        end else begin
          read_valid_q[sink] <= 1'b0;
        end
      end
      if (sink_start[ToResponse]) begin
        early_write_q <= start_write;
        early_write_error_q <= start_write && bank_head_error[sink_grant_index[ToResponse]];
        early_slot_q <= alloc_slot;
      end
      if (early_valid_q[ToResponse]) begin
        read_write_q <= early_write_q;
        read_write_error_q <= early_write_error_q;
        read_slot_q <= early_slot_q;
      end
      sink_valid_q <= read_valid_q;
      sink_beat_q <= read_beat_q;
      sink_write_q <= read_write_q;
      sink_write_error_q <= read_write_error_q;
      sink_slot_q <= read_slot_q;
    end
  end

  // The RAM's output is registered before the decoder, so neither the bank's row select nor
  // the decoder is at the end of a path into the response queue's macro or the event register
  always_ff @(posedge clk_i) begin
    for (int unsigned sink = 0; sink < Sinks; sink++) begin
      if (sink_start[sink]) begin
        early_op_q[sink] <= start_op[sink];
      end
      if (early_valid_q[sink]) begin
        read_op_q[sink] <= early_op_q[sink];
      end
      sink_op_q[sink]   <= read_op_q[sink];
      sink_code_q[sink] <= bank_rdata[read_bank_q[sink]];
    end
    sink_raw_q <= response_raw_q[read_beat_q[ToResponse]];
  end

  // Responding writes skip the decoder; their beats come from the bank's write queue head,
  // which leaves the queue once beat 1 has been issued, so both beats are copied before that.
  // Their error flag is the tracker's, for data that was already bad when it reached the line
  // buffer (a failed memory read). An atomic's single beat carries the old value instead of
  // the line.
  always_ff @(posedge clk_i) begin
    if (sink_start[ToResponse] && start_write && start_op[ToResponse].header.single) begin
      response_raw_q[0] <= beat_t'(bank_head_old_value[sink_grant_index[ToResponse]]);
    end else if (sink_start[ToResponse] && start_write) begin
      response_raw_q[0] <= data_bits(bank_head_code[sink_grant_index[ToResponse]][0]);
    end
    if (early_valid_q[ToResponse] && early_write_q) begin
      response_raw_q[1] <= data_bits(bank_head_code[early_bank_q[ToResponse]][1]);
    end
  end

  for (genvar sink = 0; sink < Sinks; sink++) begin : g_sink

    for (genvar word = 0; word < Words; word++) begin : g_decode
      smn_secded_dec #(
          .DATA_W(WordW)
      ) u_decode (
          .code_i         (sink_code_q[sink][word*WordCodeW+:WordCodeW]),
          .data_o         (sink_data[sink][word*WordW+:WordW]),
          .corrected_o    (sink_corrected[sink][word]),
          .uncorrectable_o(sink_uncorrectable[sink][word])
      );
    end

    assign sink_any_corrected[sink] = sink_valid_q[sink] && |sink_corrected[sink] &&
        !(sink == ToResponse && sink_write_q);
    assign sink_any_uncorrectable[sink] = sink_valid_q[sink] && |sink_uncorrectable[sink] &&
        !(sink == ToResponse && sink_write_q);
  end

  // A sink is free when no operation started on it in the previous cycle and its event queue
  // has room for six events: this operation's two and those of the two operations before it,
  // which may still be on their way to the queue
  logic [Sinks-1:0][EventCountW-1:0] event_count;
  logic line_room, writeback_room, scrub_idle;

  always_comb begin
    for (int unsigned sink = 0; sink < Sinks; sink++) begin
      sink_free[sink] = !early_valid_q[sink] && (event_count[sink] <= EventCountW'(EventDepth - 6));
    end
  end

  assign line_ok = sink_free[ToLine] && line_room;
  assign scrub_ok = sink_free[ToLine] && scrub_idle;
  assign writeback_ok = sink_free[ToWriteback] && writeback_room;

  // ---------------------------------------------------------------------
  // Response queue
  // ---------------------------------------------------------------------

  beat_t response_beat;
  agent_vec_t agent_full;

  assign response_beat = sink_write_q ? sink_raw_q : sink_data[ToResponse];

  smn_resp_queue #(
      .LINES      (RespLines),
      .AGENT_LINES(AGENT_LINES),
      .TRACKERS   (TRACKERS),
      .SLICE_INDEX(SLICE_INDEX)
  ) u_resp_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .reserve_valid_i(reserve_valid),
      .reserve_agent_i(reserve_agent),
      .reserve_tracker_i(reserve_tracker),
      .credit_o(response_credit),
      .admit_valid_i(admit_valid),
      .admit_tracker_i(alloc_i.tracker),
      .admit_agent_i(admit_agent),
      .retire_valid_i(release_valid_i),
      .retire_tracker_i(release_i.tracker),
      .agent_full_o(agent_full),
      .agent_room_o(rdat_agent_room_o),
      .alloc_i(sink_start[ToResponse]),
      .alloc_header_i(start_op[ToResponse].header),
      .alloc_slot_o(alloc_slot),
      .write_valid_i(sink_valid_q[ToResponse]),
      .write_slot_i(sink_slot_q),
      .write_beat_i(sink_beat_q[ToResponse]),
      .write_data_i(response_beat),
      .write_error_i(sink_write_q ? sink_write_error_q : sink_any_uncorrectable[ToResponse]),
      .write_header_i(sink_op_q[ToResponse].header),
      .announce_valid_i(read_valid_q[ToResponse] && !read_beat_q[ToResponse]),
      .announce_agent_i(read_op_q[ToResponse].header.agent),
      .queued_valid_o(rdat_queued_valid_o),
      .queued_o(rdat_queued_o),
      .rdat_pending_o(rdat_pending_o),
      .rdat_grant_i(rdat_grant_i),
      .rdat_valid_o(rdat_valid_o),
      .rdat_o(rdat_o)
  );

  // ---------------------------------------------------------------------
  // Line buffer and writeback ports
  // ---------------------------------------------------------------------

  smn_data_ports #(
      .PORT_DEPTH(PortDepth)
  ) u_ports (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .line_issue_i         (sink_start[ToLine]),
      .line_issue_op_i      (start_op[ToLine]),
      .writeback_start_i    (sink_start[ToWriteback]),
      .line_valid_i         (sink_valid_q[ToLine]),
      .line_op_i            (sink_op_q[ToLine]),
      .line_beat_i          (sink_beat_q[ToLine]),
      .line_data_i          (sink_data[ToLine]),
      .line_error_i         (sink_any_uncorrectable[ToLine]),
      .writeback_valid_i    (sink_valid_q[ToWriteback]),
      .writeback_op_i       (sink_op_q[ToWriteback]),
      .writeback_beat_i     (sink_beat_q[ToWriteback]),
      .writeback_data_i     (sink_data[ToWriteback]),
      .read_accept_i        (read_accept),
      .read_i               (read_i[1]),
      .line_room_o          (line_room),
      .writeback_room_o     (writeback_room),
      .linebuf_write_valid_o(linebuf_write_valid_o),
      .linebuf_write_o      (linebuf_write_o),
      .linebuf_write_ready_i(linebuf_write_ready_i),
      .wb_data_valid_o      (wb_data_valid_o),
      .wb_data_o            (wb_data_o),
      .wb_data_ready_i      (wb_data_ready_i),
      .wb_claim_valid_o     (wb_claim_valid_o),
      .wb_claim_id_o        (wb_claim_id_o)
  );

  // ---------------------------------------------------------------------
  // Scrub: correct a line and write it back when a beat needed correction
  // ---------------------------------------------------------------------

  logic scrub_done, scrub_done_clear;

  smn_data_scrub u_scrub (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .line_issue_i        (sink_start[ToLine]),
      .line_issue_op_i     (start_op[ToLine]),
      .line_valid_i        (sink_valid_q[ToLine]),
      .line_op_i           (sink_op_q[ToLine]),
      .line_beat_i         (sink_beat_q[ToLine]),
      .line_data_i         (sink_data[ToLine]),
      .line_corrected_i    (sink_any_corrected[ToLine]),
      .line_uncorrectable_i(sink_any_uncorrectable[ToLine]),
      .write_full_i        (write_full),
      .idle_o              (scrub_idle),
      .push_o              (scrub_push),
      .bank_o              (scrub_bank),
      .line_o              (scrub_line),
      .set_o               (scrub_set),
      .way_o               (scrub_way),
      .tracker_o           (scrub_tracker),
      .done_o              (scrub_done),
      .done_clear_i        (scrub_done_clear)
  );

  // ---------------------------------------------------------------------
  // Write completion, one a cycle from the banks and the scrubber
  // ---------------------------------------------------------------------

  localparam int unsigned DoneSources = Banks + 1;

  logic [DoneSources-1:0] done_request, done_grant;
  logic        [$clog2(DoneSources)-1:0] unused_done_index;
  logic                                  done_valid;
  tracker_id_t [        DoneSources-1:0] done_tracker;
  logic                                  done_valid_q;
  tracker_id_t                           done_tracker_q;
  tracker_id_t                           granted_tracker;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      done_request[bank] = bank_done[bank];
      done_tracker[bank] = bank_done_tracker[bank];
    end
    done_request[Banks] = scrub_done;
    done_tracker[Banks] = scrub_tracker;
  end

  smn_rr_arb #(
      .N(DoneSources)
  ) u_done_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (done_request),
      .advance_i    (1'b1),
      .grant_o      (done_grant),
      .grant_index_o(unused_done_index),
      .valid_o      (done_valid)
  );

  always_comb begin
    granted_tracker = '0;
    for (int unsigned source = 0; source < DoneSources; source++) begin
      granted_tracker |= done_tracker[source] & {TrackerIdW{done_grant[source]}};
    end
  end

  assign bank_done_clear  = done_grant[Banks-1:0];
  assign scrub_done_clear = done_grant[Banks];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q   <= 1'b0;
      done_tracker_q <= '0;
    end else begin
      done_valid_q   <= done_valid;
      done_tracker_q <= granted_tracker;
    end
  end

  assign write_done_valid_o   = done_valid_q;
  assign write_done_tracker_o = done_tracker_q;

  // ---------------------------------------------------------------------
  // Error events, one a cycle from the three sinks
  // ---------------------------------------------------------------------

  smn_data_events #(
      .EVENT_DEPTH(EventDepth)
  ) u_events (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .corrected_i    (sink_any_corrected),
      .uncorrectable_i(sink_any_uncorrectable),
      .op_i           (sink_op_q),
      .beat_i         (sink_beat_q),
      .event_count_o  (event_count),
      .error_event_o  (error_event_o)
  );

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  `SMN_ASSERT(HitNeedsCredit, read_valid_i[0] |-> response_credit != '0)
  `SMN_ASSERT(HitReadKnown, read_valid_i[0] |-> !$isunknown(read_i[0]))
  `SMN_ASSERT(HitIsResponse, read_valid_i[0] |-> read_i[0].dest == DestResponse)
  `SMN_ASSERT(ReadTrackerInRange, read_valid_i[1] |-> 32'(read_i[1].tracker) < TRACKERS)
  `SMN_ASSERT(WriteTrackerInRange, write_valid_i |-> 32'(write_i.tracker) < TRACKERS)
  `SMN_ASSERT(HitNotInReset, read_valid_i[0] |-> active_q)
  `SMN_ASSERT(ReadStable, read_valid_i[1] && !read_ready_o[1] |=> read_valid_i[1] && $stable
                          (read_i[1]))
  `SMN_ASSERT(WriteStable, write_valid_i && !write_ready_o |=> write_valid_i && $stable(write_i))
  `SMN_ASSERT(WriteDoesSomething, write_valid_i |-> write_i.write || write_i.respond)
  `SMN_ASSERT_VALID_KNOWN(ReadKnown, read_valid_i[1], read_i[1])
  `SMN_ASSERT_VALID_KNOWN(WriteKnown, write_valid_i, write_i)
  `SMN_ASSERT_KNOWN(ReadValidKnown, read_valid_i)
  `SMN_ASSERT_KNOWN(WriteValidKnown, write_valid_i)
  `SMN_ASSERT(SinkStartWhenFree, sink_start[ToLine] |-> !early_valid_q[ToLine])
  `SMN_ASSERT_KNOWN(DoneValidKnown, write_done_valid_o)
  `SMN_ASSERT_KNOWN(ReadReadyKnown, read_ready_o)
  `SMN_ASSERT_KNOWN(WriteReadyKnown, write_ready_o)
  `SMN_COVER(AllBanksBusy, &bank_issue)
  `SMN_COVER(AgentAtLineCap, |agent_full)
  `SMN_COVER(RespondWithError, sink_valid_q[ToResponse] && sink_write_q && sink_write_error_q)
  `SMN_COVER(HitReadyLow, active_q && !read_ready_o[0])

endmodule
