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
  localparam int unsigned PortCountW = $clog2(PortDepth + 1);
  localparam int unsigned EventCountW = $clog2(EventDepth + 1);

  // Injection flips check bits of beat 0 word 0 rather than data bits, one for a single error and
  // two for a double. The array then holds the error, while a responding write, which answers
  // from the data bits of its write queue entry, still returns clean data.
  localparam int unsigned InjectBitLow = WordW;
  localparam int unsigned InjectBitHigh = WordW + 1;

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

  logic                             inject_armed_q;
  logic                             inject_double_q;
  logic                             inject_data_arm;
  line_t                            scrub_line_q;
  set_t                             scrub_set_q;
  way_t                             scrub_way_q;
  tracker_id_t                      scrub_tracker_q;
  line_t                            encode_line;
  logic        [1:0][BeatCodeW-1:0] encode_code;
  logic        [1:0][BeatCodeW-1:0] write_code;
  data_read_t                       write_info;
  logic write_array, write_respond, write_error;
  logic [WordW-1:0] write_old_value;

  assign encode_line = scrub_push ? scrub_line_q : write_i.data;

  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : g_encode_beat
    for (genvar word = 0; word < Words; word++) begin : g_encode_word
      smn_secded_enc #(
          .DATA_W(WordW)
      ) u_encode (
          .data_i(encode_line[beat*BeatW+word*WordW+:WordW]),
          .code_o(encode_code[beat][word*WordCodeW+:WordCodeW])
      );
    end
  end

  always_comb begin
    write_code = encode_code;
    if (!scrub_push && inject_armed_q) begin
      write_code[0][InjectBitLow]  = !encode_code[0][InjectBitLow];
      write_code[0][InjectBitHigh] = encode_code[0][InjectBitHigh] ^ inject_double_q;
    end
  end

  // A new arm replaces one that has not fired. A write accepted in the cycle of the arm still
  // takes the old one.
  assign inject_data_arm = inject_i.arm &&
      (inject_i.kind == InjectDataDouble || inject_i.kind == InjectDataSingle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_armed_q  <= 1'b0;
      inject_double_q <= 1'b0;
    end else if (inject_data_arm) begin
      inject_armed_q  <= 1'b1;
      inject_double_q <= (inject_i.kind == InjectDataDouble);
    end else if (write_accept && write_i.write) begin
      inject_armed_q <= 1'b0;
    end
  end

  always_comb begin
    write_info = '0;
    if (scrub_push) begin
      write_info.set = scrub_set_q;
      write_info.way = scrub_way_q;
      write_info.tracker = scrub_tracker_q;
      write_info.dest = DestScrub;
      write_array = 1'b1;
      write_respond = 1'b0;
      write_error = 1'b0;
      write_old_value = '0;
    end else begin
      write_info.set = write_i.set;
      write_info.way = write_i.way;
      write_info.tracker = write_i.tracker;
      write_info.header = write_i.header;
      write_info.dest = write_i.respond ? DestResponse : DestLineBuffer;
      write_array = write_i.write;
      write_respond = write_i.respond;
      write_error = write_i.error;
      write_old_value = write_i.atomic.valid ? write_old_value_i : '0;
    end
  end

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
  logic [PortCountW-1:0] line_credit_q, writeback_credit_q;

  typedef enum logic [1:0] {
    ScrubIdle,
    ScrubRead,
    ScrubRewrite,
    ScrubDone
  } scrub_state_e;

  scrub_state_e scrub_state_q;

  always_comb begin
    for (int unsigned sink = 0; sink < Sinks; sink++) begin
      sink_free[sink] = !early_valid_q[sink] && (event_count[sink] <= EventCountW'(EventDepth - 6));
    end
  end

  assign line_ok = sink_free[ToLine] && (line_credit_q >= PortCountW'(2'd2));
  assign scrub_ok = sink_free[ToLine] && (scrub_state_q == ScrubIdle);
  assign writeback_ok = sink_free[ToWriteback] && (writeback_credit_q >= PortCountW'(2'd2));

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

  logic line_push, line_pop, line_full, line_empty;
  linebuf_write_t line_beat;
  logic writeback_push, writeback_pop, writeback_full, writeback_empty;
  wb_data_t writeback_beat;
  logic [PortCountW-1:0] line_count, writeback_count;
  logic line_start, writeback_start;

  assign line_push = sink_valid_q[ToLine] && sink_op_q[ToLine].dest != DestScrub;
  assign line_beat.tracker = sink_op_q[ToLine].tracker;
  assign line_beat.beat = sink_beat_q[ToLine];
  assign line_beat.data = sink_data[ToLine];
  assign line_beat.error = sink_any_uncorrectable[ToLine];

  smn_fifo #(
      .T    (linebuf_write_t),
      .DEPTH(PortDepth)
  ) u_line_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (line_push),
      .data_i (line_beat),
      .full_o (line_full),
      .pop_i  (line_pop),
      .data_o (linebuf_write_o),
      .empty_o(line_empty),
      .count_o(line_count)
  );

  assign linebuf_write_valid_o = !line_empty;
  assign line_pop = !line_empty && linebuf_write_ready_i;

  assign writeback_push = sink_valid_q[ToWriteback];
  assign writeback_beat.wb_id = sink_op_q[ToWriteback].wb_id;
  assign writeback_beat.beat = sink_beat_q[ToWriteback];
  assign writeback_beat.data = sink_data[ToWriteback];

  smn_fifo #(
      .T    (wb_data_t),
      .DEPTH(PortDepth)
  ) u_writeback_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (writeback_push),
      .data_i (writeback_beat),
      .full_o (writeback_full),
      .pop_i  (writeback_pop),
      .data_o (wb_data_o),
      .empty_o(writeback_empty),
      .count_o(writeback_count)
  );

  assign wb_data_valid_o = !writeback_empty;
  assign writeback_pop   = !writeback_empty && wb_data_ready_i;

  // A writeback read claims its entry the cycle after it is accepted, which is before the
  // tracker can commit the entry. Snoop data that came in anyway (a core that sent its data but
  // never answered the snoop) must not be written to memory in place of the array's beats.
  logic   wb_claim_valid_q;
  wb_id_t wb_claim_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_claim_valid_q <= 1'b0;
      wb_claim_id_q <= '0;
    end else begin
      wb_claim_valid_q <= read_accept && read_i[1].dest == DestWriteback;
      if (read_accept) begin
        wb_claim_id_q <= read_i[1].wb_id;
      end
    end
  end

  assign wb_claim_valid_o = wb_claim_valid_q;
  assign wb_claim_id_o = wb_claim_id_q;

  // Both beats' places are taken when the operation starts
  assign line_start = sink_start[ToLine] && start_op[ToLine].dest != DestScrub;
  assign writeback_start = sink_start[ToWriteback];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_credit_q <= PortCountW'(PortDepth);
      writeback_credit_q <= PortCountW'(PortDepth);
    end else begin
      line_credit_q <= line_credit_q - (line_start ? PortCountW'(2'd2) : '0) + PortCountW'(line_pop);
      writeback_credit_q <= writeback_credit_q - (writeback_start ? PortCountW'(2'd2) : '0) +
          PortCountW'(writeback_pop);
    end
  end

  // ---------------------------------------------------------------------
  // Scrub: correct a line and write it back when a beat needed correction
  // ---------------------------------------------------------------------

  logic scrub_start, scrub_beat, scrub_last;
  logic scrub_fixed_q, scrub_bad_q;
  logic scrub_done_clear;

  assign scrub_start = sink_start[ToLine] && start_op[ToLine].dest == DestScrub;
  assign scrub_beat  = sink_valid_q[ToLine] && sink_op_q[ToLine].dest == DestScrub;
  assign scrub_last  = scrub_beat && sink_beat_q[ToLine];
  assign scrub_bank  = bank_of(scrub_set_q[BankW-1:0], scrub_way_q[BankW-1:0]);
  assign scrub_push  = (scrub_state_q == ScrubRewrite) && !write_full[scrub_bank];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_state_q <= ScrubIdle;
      scrub_fixed_q <= 1'b0;
      scrub_bad_q <= 1'b0;
      scrub_set_q <= '0;
      scrub_way_q <= '0;
      scrub_tracker_q <= '0;
    end else begin
      case (scrub_state_q)
        ScrubIdle: begin
          if (scrub_start) begin
            scrub_state_q <= ScrubRead;
            scrub_fixed_q <= 1'b0;
            scrub_bad_q <= 1'b0;
            scrub_set_q <= start_op[ToLine].set;
            scrub_way_q <= start_op[ToLine].way;
            scrub_tracker_q <= start_op[ToLine].tracker;
          end
        end
        ScrubRead: begin
          if (scrub_beat) begin
            scrub_fixed_q <= scrub_fixed_q || sink_any_corrected[ToLine];
            scrub_bad_q   <= scrub_bad_q || sink_any_uncorrectable[ToLine];
          end
          // An uncorrectable beat is left as it is, so that later reads still see the error
          if (scrub_last) begin
            if ((scrub_fixed_q || sink_any_corrected[ToLine]) &&
                !(scrub_bad_q || sink_any_uncorrectable[ToLine])) begin
              scrub_state_q <= ScrubRewrite;
            end else begin
              scrub_state_q <= ScrubDone;
            end
          end
        end
        ScrubRewrite: begin
          if (scrub_push) begin
            scrub_state_q <= ScrubIdle;
          end
        end
        default: begin
          if (scrub_done_clear) begin
            scrub_state_q <= ScrubIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (scrub_beat && !sink_beat_q[ToLine]) begin
      scrub_line_q[0+:BeatW] <= sink_data[ToLine];
    end
    if (scrub_beat && sink_beat_q[ToLine]) begin
      scrub_line_q[BeatW+:BeatW] <= sink_data[ToLine];
    end
  end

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
    done_request[Banks] = (scrub_state_q == ScrubDone);
    done_tracker[Banks] = scrub_tracker_q;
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

  error_event_t [Sinks-1:0] sink_event;
  error_event_t [Sinks-1:0] event_stage_q;
  logic         [Sinks-1:0] event_stage_valid_q;
  error_event_t [Sinks-1:0] event_head;
  logic [Sinks-1:0] event_push, event_pop, event_empty, event_full;
  logic [Sinks-1:0] event_wanted, event_refused;
  logic         [              1:0] refused_count;
  logic         [        Sinks-1:0] event_grant;
  logic         [$clog2(Sinks)-1:0] unused_event_index;
  logic                             event_valid;
  error_event_t                     error_event_q;
  error_event_t                     granted_event;

  always_comb begin
    for (int unsigned sink = 0; sink < Sinks; sink++) begin
      sink_event[sink] = '0;
      sink_event[sink].valid = 1'b1;
      sink_event[sink].kind = sink_any_uncorrectable[sink] ? EvDataUncorr : EvDataCorrected;
      sink_event[sink].set = sink_op_q[sink].set;
      sink_event[sink].way = sink_op_q[sink].way;
      sink_event[sink].beat = sink_beat_q[sink];
      sink_event[sink].agent = (sink == ToResponse) ? sink_op_q[sink].header.agent : '0;
      event_wanted[sink] = event_stage_valid_q[sink];
      event_refused[sink] = event_wanted[sink] && event_full[sink] && !event_pop[sink];
      event_push[sink] = event_wanted[sink] && !event_refused[sink];
    end
    refused_count = 2'(event_refused[0]) + 2'(event_refused[1]) + 2'(event_refused[2]);
  end

  // Events are registered after the decoder, so the queue count is not at the end of the
  // array read path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_stage_valid_q <= '0;
    end else begin
      for (int unsigned sink = 0; sink < Sinks; sink++) begin
        event_stage_valid_q[sink] <= sink_any_corrected[sink] || sink_any_uncorrectable[sink];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    event_stage_q <= sink_event;
  end

  for (genvar sink = 0; sink < Sinks; sink++) begin : g_event
    smn_fifo #(
        .T    (error_event_t),
        .DEPTH(EventDepth)
    ) u_event_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (event_push[sink]),
        .data_i (event_stage_q[sink]),
        .full_o (event_full[sink]),
        .pop_i  (event_pop[sink]),
        .data_o (event_head[sink]),
        .empty_o(event_empty[sink]),
        .count_o(event_count[sink])
    );
  end

  smn_rr_arb #(
      .N(Sinks)
  ) u_event_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (~event_empty),
      .advance_i    (1'b1),
      .grant_o      (event_grant),
      .grant_index_o(unused_event_index),
      .valid_o      (event_valid)
  );

  assign event_pop = event_grant;

  always_comb begin
    granted_event = '0;
    for (int unsigned sink = 0; sink < Sinks; sink++) begin
      granted_event |= event_head[sink] & {$bits(error_event_t) {event_grant[sink]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_event_q <= '0;
    end else begin
      error_event_q <= event_valid ? granted_event : '0;
      error_event_q.dropped <= 4'(refused_count);
    end
  end

  assign error_event_o = error_event_q;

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
  `SMN_ASSERT(LinePortNoOverflow, line_push |-> !line_full)
  `SMN_ASSERT(WritebackPortNoOverflow, writeback_push |-> !writeback_full)
  `SMN_ASSERT(LineCreditBounded, 32'(line_credit_q) + 32'(line_count) <= PortDepth)
  `SMN_ASSERT(WritebackCreditBounded, 32'(writeback_credit_q) + 32'(writeback_count) <= PortDepth)
  `SMN_ASSERT(EventNoOverflow, (event_push & event_full & ~event_pop) == '0)
  `SMN_ASSERT(ScrubOneAtATime, scrub_start |-> scrub_state_q == ScrubIdle)
  `SMN_ASSERT(LinebufStable,
              linebuf_write_valid_o && !linebuf_write_ready_i |=> linebuf_write_valid_o && $stable
              (linebuf_write_o))
  `SMN_ASSERT(WbDataStable, wb_data_valid_o && !wb_data_ready_i |=> wb_data_valid_o && $stable
                            (wb_data_o))
  `SMN_ASSERT_KNOWN(DoneValidKnown, write_done_valid_o)
  `SMN_ASSERT_KNOWN(ErrorValidKnown, error_event_o.valid)
  `SMN_ASSERT_KNOWN(ReadReadyKnown, read_ready_o)
  `SMN_ASSERT_KNOWN(WriteReadyKnown, write_ready_o)
  `SMN_ASSERT(ClaimIdInRange, wb_claim_valid_o |-> 32'(wb_claim_id_o) < WbEntries)
  `SMN_ASSERT_KNOWN(ClaimValidKnown, wb_claim_valid_o)
  `SMN_COVER(AllBanksBusy, &bank_issue)
  `SMN_COVER(AgentAtLineCap, |agent_full)
  `SMN_COVER(RespondWithError, sink_valid_q[ToResponse] && sink_write_q && sink_write_error_q)
  `SMN_COVER(ScrubRewrites, scrub_push)
  `SMN_COVER(InjectedSingle, inject_armed_q && !inject_double_q && write_accept && write_i.write)
  `SMN_COVER(InjectedDouble, inject_armed_q && inject_double_q && write_accept && write_i.write)
  `SMN_COVER(EventRefused, |event_refused)
  `SMN_COVER(HitReadyLow, active_q && !read_ready_o[0])

endmodule
