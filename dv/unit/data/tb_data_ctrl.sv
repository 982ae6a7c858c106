// Self-checking testbench of the data array controller

`timescale 1ns / 1ps

module tb_data_ctrl;
  import smn_pkg::*;
  import smn_slice_pkg::*;

  localparam int unsigned SETS = 256;
  localparam int unsigned TRACKERS = 48;
  localparam int unsigned LEAD = 4;
  localparam int unsigned AgentLines = 8;
  localparam int unsigned SliceIndex = 3;
  localparam int unsigned Rows = SETS * Ways;
  localparam int unsigned PoolRows = 64;
  localparam int unsigned MaxCycles = 60000;
  localparam int unsigned WordW = 64;
  localparam int unsigned WordCodeW = 72;

  // Expectation kinds
  localparam int KindResponse = 0;
  localparam int KindLine = 1;
  localparam int KindWriteback = 2;
  localparam int KindScrub = 3;
  localparam int KindWrite = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic           [1:0] read_valid;
  data_read_t     [1:0] read;
  logic           [1:0] read_ready;
  logic                 write_valid;
  data_write_t          write;
  logic           [63:0] write_old_value;
  logic                 alloc_valid;
  tracker_alloc_t       alloc;
  logic                 release_valid;
  lock_release_t        release_request;
  logic [NumAgents-1:0][3:0] agent_room;
  int                   singles_checked;
  logic                 write_ready;
  logic                 done_valid;
  tracker_id_t          done_tracker;
  agent_vec_t           pending;
  grant_t               grant;
  logic                 rdat_valid;
  slice_rdat_t          rdat;
  logic                 line_valid;
  linebuf_write_t       line_beat;
  logic                 line_ready;
  logic                 wb_valid;
  wb_data_t             wb_beat;
  logic                 wb_ready;
  logic                 claim_valid;
  wb_id_t               claim_id;
  slice_inject_t        inject;
  error_event_t         error_event;

  smn_data_ctrl #(
      .SETS       (SETS),
      .TRACKERS   (TRACKERS),
      .SLICE_INDEX(SliceIndex),
      .READ_LEAD  (LEAD),
      .AGENT_LINES(AgentLines)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .read_valid_i         (read_valid),
      .read_i               (read),
      .read_ready_o         (read_ready),
      .write_valid_i        (write_valid),
      .write_i              (write),
      .write_old_value_i    (write_old_value),
      .alloc_valid_i        (alloc_valid),
      .alloc_i              (alloc),
      .release_valid_i      (release_valid),
      .release_i            (release_request),
      .rdat_agent_room_o    (agent_room),
      .write_ready_o        (write_ready),
      .write_done_valid_o   (done_valid),
      .write_done_tracker_o (done_tracker),
      .rdat_pending_o       (pending),
      .rdat_grant_i         (grant),
      .rdat_valid_o         (rdat_valid),
      .rdat_o               (rdat),
      .linebuf_write_valid_o(line_valid),
      .linebuf_write_o      (line_beat),
      .linebuf_write_ready_i(line_ready),
      .wb_data_valid_o      (wb_valid),
      .wb_data_o            (wb_beat),
      .wb_data_ready_i      (wb_ready),
      .wb_claim_valid_o     (claim_valid),
      .wb_claim_id_o        (claim_id),
      .inject_i             (inject),
      .error_event_o        (error_event)
  );

  // ---------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------

  typedef struct {
    int           kind;
    int           row;
    line_t        data;
    line_t        stored;  // data bits as held in the array, what an uncorrectable beat carries
    int           status[2];
    rdat_header_t header;
    bit           got_beat0;
    int           issued;
    bit           poisoned;
    bit           single;
    logic [63:0]  old_value;
  } expect_t;

  typedef struct {
    int key;
    int cycle;
  } claim_t;

  typedef struct {
    error_kind_e kind;
    set_t        set;
    way_t        way;
    logic        beat;
  } event_t;

  line_t                   model           [     Rows];
  bit                      known           [     Rows];
  bit                      writing         [     Rows];
  int                      presented       [     Rows];
  int                      outstanding     [     Rows];
  int                      flips           [     Rows] [2] [4];
  line_t                   data_flips      [     Rows];
  int                      pool            [ PoolRows];

  expect_t                 response_expect [int];
  expect_t                 line_expect     [int];
  expect_t                 writeback_expect[int];
  expect_t                 done_expect     [int];
  event_t                  event_expect    [        $];
  int                      free_trackers   [        $];
  int                      free_wb_ids     [        $];
  int                      next_txn        [NumAgents];
  claim_t                  claim_due       [        $];
  bit                      claimed         [int];

  int                      errors;
  int                      cycle;
  int                      done_per_bank   [        4] [5];

  // Traffic knobs, in percent per cycle
  int                      hit_rate;
  int                      read_rate;
  int                      write_rate;
  int                      grant_rate;
  int                      line_ready_rate;
  int                      wb_ready_rate;
  int                      scrub_share;
  int                      poison_share;
  int                      forced_agent = -1;
  int                      forced_tracker = -1;
  int                      atomic_share;
  int                      poisoned_beats;
  bit      [NumAgents-1:0] stalled;
  int                      forced_row;
  int                      forced_kind;
  bit                      plain_writes;
  int                      lines_delivered;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic set_t set_of(int row);
    return set_t'(row / Ways);
  endfunction

  function automatic way_t way_of(int row);
    return way_t'(row % Ways);
  endfunction

  function automatic int bank_of(int row);
    return (int'(set_of(row)) ^ int'(way_of(row))) & 3;
  endfunction

  function automatic int beat_status(int row, int beat);
    int status = 0;
    for (int word = 0; word < 4; word++) begin
      if (flips[row][beat][word] >= 2) return 2;
      if (flips[row][beat][word] == 1) status = 1;
    end
    return status;
  endfunction

  // A word with two flips comes out as stored, while the decoder corrects a word with one
  function automatic line_t stored_line(int row);
    line_t line;
    line = model[row];
    for (int beat = 0; beat < 2; beat++) begin
      for (int word = 0; word < 4; word++) begin
        if (flips[row][beat][word] >= 2) begin
          line[beat*BeatW+word*WordW+:WordW] ^= data_flips[row][beat*BeatW+word*WordW+:WordW];
        end
      end
    end
    return line;
  endfunction

  function automatic beat_t beat_of(line_t line, int beat);
    return line[beat*BeatW+:BeatW];
  endfunction

  function automatic line_t random_line();
    line_t line;
    for (int word = 0; word < LineW / 32; word++) begin
      line[word*32+:32] = $urandom;
    end
    return line;
  endfunction

  function automatic void expect_events(int row, int status0, int status1);
    int status[2];
    status[0] = status0;
    status[1] = status1;
    for (int beat = 0; beat < 2; beat++) begin
      if (status[beat] != 0) begin
        event_t expected;
        expected.kind = (status[beat] == 2) ? EvDataUncorr : EvDataCorrected;
        expected.set  = set_of(row);
        expected.way  = way_of(row);
        expected.beat = logic'(beat);
        event_expect.push_back(expected);
      end
    end
  endfunction

  // A read may start on a row whose contents are known and that no write holds
  function automatic bit pick_read_row(output int row);
    if (forced_row >= 0) begin
      row = forced_row;
      return known[row] && !writing[row];
    end
    for (int attempt = 0; attempt < 8; attempt++) begin
      row = pool[$urandom_range(PoolRows-1)];
      if (known[row] && !writing[row]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A write or scrub may start on a row that no read is still waiting to enter
  function automatic bit pick_write_row(output int row);
    if (forced_row >= 0) begin
      row = forced_row;
      return !writing[row] && presented[row] == 0;
    end
    for (int attempt = 0; attempt < 8; attempt++) begin
      row = pool[$urandom_range(PoolRows-1)];
      if (!writing[row] && presented[row] == 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic rdat_header_t random_header(int agent, int txn);
    rdat_header_t header;
    header = '0;
    header.agent  = agent_id_t'(agent);
    header.txn_id = txn_id_t'(txn);
    header.handle = handle_t'($urandom);
    // A response handle names a live tracker; only snoop handles may hold any value
    if (!header.handle.snoop) header.handle.tracker = tracker_id_t'($urandom_range(TRACKERS - 1));
    header.state  = priv_state_e'($urandom_range(3));
    header.stash  = 1'($urandom);
    return header;
  endfunction

  function automatic bit take_txn(output int agent, output int txn);
    agent = (forced_agent >= 0) ? forced_agent : $urandom_range(NumAgents - 1);
    txn   = next_txn[agent];
    if (response_expect.exists(agent * 256 + txn)) return 1'b0;
    next_txn[agent] = (txn + 1) % 256;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------
  // Arbiter model for port 0: a pass issued while read_ready_o[0] is high brings its read LEAD
  // cycles later
  // ---------------------------------------------------------------------

  typedef struct {
    bit         valid;
    data_read_t op;
    int         row;
  } hit_stage_t;

  hit_stage_t hit_pipe          [LEAD-1];
  hit_stage_t hit_out;
  int         hit_latency_start;
  int         hit_latency;
  int         hit_latency_agent;

  task automatic make_hit(output hit_stage_t stage);
    int row, agent, txn;
    expect_t expected;
    stage.valid = 1'b0;
    if (!pick_read_row(row)) return;
    if (!take_txn(agent, txn)) return;
    // The arbiter holds new requests of an agent at its line cap
    if (agent_room[agent] == '0) begin
      next_txn[agent] = txn;
      return;
    end
    stage.valid = 1'b1;
    stage.row = row;
    stage.op = '0;
    stage.op.set = set_of(row);
    stage.op.way = way_of(row);
    stage.op.dest = DestResponse;
    stage.op.tracker = tracker_id_t'($urandom_range(TRACKERS - 1));
    stage.op.header = random_header(agent, txn);
    expected.kind = KindResponse;
    expected.row = row;
    expected.data = model[row];
    expected.stored = stored_line(row);
    expected.status[0] = beat_status(row, 0);
    expected.status[1] = beat_status(row, 1);
    expected.header = stage.op.header;
    expected.got_beat0 = 1'b0;
    expected.issued = cycle;
    response_expect[agent*256+txn] = expected;
    expect_events(row, expected.status[0], expected.status[1]);
    presented[row]++;
    outstanding[row]++;
  endtask

  // ---------------------------------------------------------------------
  // Port 1 and write drivers
  // ---------------------------------------------------------------------

  int read_row_q;
  int read_key_q;
  int read_kind_q;
  expect_t read_expect_q;
  int write_row_q;
  expect_t write_expect_q;
  int write_response_key_q;
  typedef struct packed {
    inject_kind_e          kind;
    logic [InjectBitW-1:0] bit_index;
    logic [1:0]            word;
    logic                  beat;
  } injection_t;

  injection_t inject_queue[$];
  injection_t inject_next_write;
  int injected[inject_kind_e];
  int injected_data_bits;

  task automatic make_read();
    int row, agent, txn, kind, key;
    expect_t expected;
    data_read_t op;
    int pick;
    pick = $urandom_range(99);
    if (forced_kind >= 0) begin
      kind = forced_kind;
    end else if (pick < scrub_share) begin
      kind = KindScrub;
    end else begin
      kind = (pick % 3 == 0) ? KindResponse : (pick % 3 == 1) ? KindLine : KindWriteback;
    end
    if (kind == KindScrub) begin
      if (!pick_write_row(row) || !known[row]) return;
    end else begin
      if (!pick_read_row(row)) return;
    end
    op = '0;
    op.set = set_of(row);
    op.way = way_of(row);
    case (kind)
      KindResponse: begin
        if (!take_txn(agent, txn)) return;
        op.dest = DestResponse;
        op.tracker = tracker_id_t'((forced_tracker >= 0) ? forced_tracker :
                                   $urandom_range(TRACKERS - 1));
        op.header = random_header(agent, txn);
        key = agent * 256 + txn;
      end
      KindWriteback: begin
        if (free_wb_ids.size() == 0) return;
        free_wb_ids.shuffle();
        key = free_wb_ids.pop_front();
        op.dest = DestWriteback;
        op.wb_id = wb_id_t'(key);
      end
      default: begin
        if (free_trackers.size() == 0) return;
        free_trackers.shuffle();
        key = free_trackers.pop_front();
        op.dest = (kind == KindScrub) ? DestScrub : DestLineBuffer;
        op.tracker = tracker_id_t'(key);
      end
    endcase
    expected.kind = kind;
    expected.row = row;
    expected.data = model[row];
    expected.stored = stored_line(row);
    expected.status[0] = beat_status(row, 0);
    expected.status[1] = beat_status(row, 1);
    expected.header = op.header;
    expected.got_beat0 = 1'b0;
    expected.issued = cycle;
    read_expect_q = expected;
    read_key_q = key;
    read_kind_q = kind;
    read_row_q = row;
    if (kind == KindScrub) begin
      writing[row] = 1'b1;
    end else begin
      presented[row]++;
    end
    read_valid[1] <= 1'b1;
    read[1] <= op;
  endtask

  task automatic accept_read();
    int row = read_row_q;
    case (read_kind_q)
      KindResponse: response_expect[read_key_q] = read_expect_q;
      KindLine: line_expect[read_key_q] = read_expect_q;
      KindWriteback: writeback_expect[read_key_q] = read_expect_q;
      default: done_expect[read_key_q] = read_expect_q;
    endcase
    expect_events(row, read_expect_q.status[0], read_expect_q.status[1]);
    if (read_kind_q == KindWriteback) begin
      claim_due.push_back('{key: read_key_q, cycle: cycle + 1});
    end
    if (read_kind_q != KindScrub) begin
      presented[row]--;
    end
    outstanding[row]++;
  endtask

  task automatic make_write(bit respond, bit array);
    int row, agent, txn, tracker;
    data_write_t op;
    expect_t expected;
    if (free_trackers.size() == 0) return;
    if (!pick_write_row(row)) return;
    if (!array && !known[row]) return;
    op = '0;
    write_response_key_q = -1;
    if (respond) begin
      if (!take_txn(agent, txn)) return;
      op.header = random_header(agent, txn);
      write_response_key_q = agent * 256 + txn;
    end
    free_trackers.shuffle();
    tracker = free_trackers.pop_front();
    op.set = set_of(row);
    op.way = way_of(row);
    op.tracker = tracker_id_t'(tracker);
    op.write = array;
    op.respond = respond;
    op.error = respond && poison_share > $urandom_range(99);
    op.data = array ? random_line() : model[row];
    expected.kind = KindWrite;
    expected.row = row;
    expected.data = op.data;
    expected.stored = op.data;
    expected.status[0] = 0;
    expected.status[1] = 0;
    expected.header = op.header;
    expected.got_beat0 = 1'b0;
    expected.issued = cycle;
    expected.poisoned = op.error;
    expected.single = 1'b0;
    expected.old_value = '0;
    // An atomic's result: one beat with the old value, the line written as usual
    if (respond && atomic_share > $urandom_range(99)) begin
      op.atomic.valid = 1'b1;
      op.header.single = 1'b1;
      op.header.protocol_error = ($urandom_range(0, 3) == 0);
      expected.header = op.header;
      expected.single = 1'b1;
      expected.old_value = {$urandom, $urandom};
    end
    write_old_value <= expected.old_value;
    write_expect_q = expected;
    write_row_q = row;
    writing[row] = 1'b1;
    write_valid <= 1'b1;
    write <= op;
  endtask

  task automatic accept_write();
    int row = write_row_q;
    done_expect[int'(write.tracker)] = write_expect_q;
    if (write.respond) begin
      response_expect[write_response_key_q] = write_expect_q;
    end
    if (write.write) begin
      model[row] = write.data;
      known[row] = 1'b1;
      for (int beat = 0; beat < 2; beat++) begin
        for (int word = 0; word < 4; word++) begin
          flips[row][beat][word] = 0;
        end
      end
      data_flips[row] = '0;
      // The armed bit, and for two bits the next one up, of the chosen word
      if (inject_next_write.kind != InjectNone) begin
        int positions[$];
        positions.push_back(int'(inject_next_write.bit_index));
        if (inject_next_write.kind == InjectDataDouble) begin
          positions.push_back((int'(inject_next_write.bit_index) + 1) % WordCodeW);
        end
        foreach (positions[index]) begin
          if (positions[index] < WordW) begin
            data_flips[row][int'(inject_next_write.beat)*BeatW+int'(inject_next_write.word)*WordW+
                            positions[index]] = 1'b1;
            injected_data_bits++;
          end
        end
        flips[row][inject_next_write.beat][inject_next_write.word] = positions.size();
        injected[inject_next_write.kind]++;
        inject_next_write = '0;
      end
    end
    outstanding[row]++;
  endtask

  // ---------------------------------------------------------------------
  // Bit flips in the array behind the controller
  // ---------------------------------------------------------------------

  task automatic flip_bit(int row, int beat, int bit_index);
    int ram_row;
    ram_row = int'(set_of(row)) * 8 + (int'(way_of(row)) / 4) * 2 + beat;
    case (bank_of(
        row
    ))
      0:
      dut.g_bank[0].u_bank.u_ram.g_flops.memory[ram_row][bit_index] =
          !dut.g_bank[0].u_bank.u_ram.g_flops.memory[ram_row][bit_index];
      1:
      dut.g_bank[1].u_bank.u_ram.g_flops.memory[ram_row][bit_index] =
          !dut.g_bank[1].u_bank.u_ram.g_flops.memory[ram_row][bit_index];
      2:
      dut.g_bank[2].u_bank.u_ram.g_flops.memory[ram_row][bit_index] =
          !dut.g_bank[2].u_bank.u_ram.g_flops.memory[ram_row][bit_index];
      default:
      dut.g_bank[3].u_bank.u_ram.g_flops.memory[ram_row][bit_index] =
          !dut.g_bank[3].u_bank.u_ram.g_flops.memory[ram_row][bit_index];
    endcase
  endtask

  // One or two flipped bits in one word of an idle row
  task automatic corrupt_row(int row, int count);
    int beat, word, first, second;
    beat   = $urandom_range(1);
    word   = $urandom_range(3);
    first  = $urandom_range(WordCodeW - 1);
    second = (first + 1 + $urandom_range(WordCodeW - 2)) % WordCodeW;
    flip_bit(row, beat, word * WordCodeW + first);
    if (first < WordW) data_flips[row][beat*BeatW+word*WordW+first] ^= 1'b1;
    if (count == 2) begin
      flip_bit(row, beat, word * WordCodeW + second);
      if (second < WordW) data_flips[row][beat*BeatW+word*WordW+second] ^= 1'b1;
    end
    flips[row][beat][word] += count;
  endtask

  function automatic bit row_idle(int row);
    return known[row] && !writing[row] && presented[row] == 0 && outstanding[row] == 0 &&
        beat_status(row, 0) < 2 && beat_status(row, 1) < 2 &&
        flips[row][0][0] + flips[row][0][1] + flips[row][0][2] + flips[row][0][3] +
        flips[row][1][0] + flips[row][1][1] + flips[row][1][2] + flips[row][1][3] == 0;
  endfunction

  // ---------------------------------------------------------------------
  // Monitors and drivers, all on the clock edge in a fixed order
  // ---------------------------------------------------------------------

  bit granted_last;
  int grant_agent_q[$];
  int grant_set;
  int grant_set_last;
  int grant_set_before;
  int stream_key;
  int stream_beat0_cycle;
  int wb_seen[int];
  int line_seen[int];
  int idle_cycles;

  task automatic complete(int row, int kind);
    outstanding[row]--;
    done_per_bank[bank_of(row)][kind]++;
  endtask

  task automatic check_rdat();
    int key;
    expect_t expected;
    int beat;
    if (!rdat_valid) return;
    beat = int'(rdat.rdat.beat);
    key  = int'(rdat.agent) * 256 + int'(rdat.rdat.txn_id);
    if (beat == 0) begin
      if (grant_agent_q.size() == 0) begin
        fail("RDAT beat 0 without a grant");
        return;
      end
      if (int'(rdat.agent) != grant_agent_q.pop_front()) fail("RDAT for an agent not granted");
      stream_key = key;
      stream_beat0_cycle = cycle;
    end else begin
      if (stream_beat0_cycle != cycle - 1 || stream_key != key)
        fail("RDAT beat 1 not right after beat 0");
    end
    if (!response_expect.exists(key)) begin
      fail($sformatf("unexpected RDAT agent %0d txn %0d", rdat.agent, rdat.rdat.txn_id));
      return;
    end
    expected = response_expect[key];
    if (rdat.rdat.last !== logic'(beat || expected.single)) fail("RDAT last flag");
    if (expected.single) begin
      if (beat != 0) fail("RDAT beat 1 of a single-beat response");
      if (expected.poisoned) begin
        if (rdat.rdat.err !== ErrData) fail("single beat of a write with its error set without ErrData");
      end else if (expected.header.protocol_error) begin
        if (rdat.rdat.err !== ErrProtocol) fail("single beat without ErrProtocol");
      end else if (rdat.rdat.err !== ErrNone) begin
        fail("single beat with an error");
      end
      if (rdat.rdat.data !== beat_t'(expected.old_value)) fail("single beat data is not the old value");
      response_expect.delete(key);
      lines_delivered++;
      singles_checked++;
      return;
    end
    if (rdat.rdat.slice !== slice_id_t'(SliceIndex)) fail("RDAT slice");
    if (rdat.rdat.handle !== expected.header.handle || rdat.rdat.state !== expected.header.state ||
        rdat.rdat.stash !== expected.header.stash) begin
      fail("RDAT header");
    end
    if (expected.status[beat] == 2) begin
      if (rdat.rdat.err !== ErrData) fail("RDAT of an uncorrectable beat without ErrData");
    end else if (expected.poisoned) begin
      if (rdat.rdat.err !== ErrData) fail("RDAT of a write with its error set without ErrData");
      poisoned_beats++;
    end else begin
      if (rdat.rdat.err !== ErrNone) fail("RDAT error flag on a good beat");
    end
    if (rdat.rdat.data !== beat_of((expected.status[beat] == 2) ? expected.stored : expected.data,
                                   beat)) begin
      fail($sformatf("RDAT data, row %0d beat %0d", expected.row, beat));
    end
    if (beat == 1) begin
      response_expect.delete(key);
      lines_delivered++;
      if (expected.kind == KindResponse) begin
        complete(expected.row, KindResponse);
      end
    end
  endtask

  task automatic check_line();
    int key;
    expect_t expected;
    int beat;
    if (!(line_valid && line_ready)) return;
    key  = int'(line_beat.tracker);
    beat = int'(line_beat.beat);
    if (!line_expect.exists(key)) begin
      fail($sformatf("unexpected line buffer beat for tracker %0d", key));
      return;
    end
    expected = line_expect[key];
    if (beat != (line_seen.exists(key) ? 1 : 0)) fail("line buffer beats out of order");
    if (line_beat.error !== (expected.status[beat] == 2)) fail("line buffer error flag");
    if (line_beat.data !== beat_of((expected.status[beat] == 2) ? expected.stored : expected.data,
                                   beat)) begin
      fail($sformatf("line buffer data, row %0d beat %0d", expected.row, beat));
    end
    if (beat == 1) begin
      line_expect.delete(key);
      line_seen.delete(key);
      free_trackers.push_back(key);
      complete(expected.row, KindLine);
    end else begin
      line_seen[key] = 1;
    end
  endtask

  task automatic check_writeback();
    int key;
    expect_t expected;
    int beat;
    if (!(wb_valid && wb_ready)) return;
    key  = int'(wb_beat.wb_id);
    beat = int'(wb_beat.beat);
    if (!writeback_expect.exists(key)) begin
      fail($sformatf("unexpected writeback beat for entry %0d", key));
      return;
    end
    expected = writeback_expect[key];
    if (!claimed.exists(key)) fail($sformatf("writeback beat for entry %0d before its claim", key));
    if (beat != (wb_seen.exists(key) ? 1 : 0)) fail("writeback beats out of order");
    if (wb_beat.data !== beat_of((expected.status[beat] == 2) ? expected.stored : expected.data,
                                 beat)) begin
      fail($sformatf("writeback data, row %0d beat %0d", expected.row, beat));
    end
    if (beat == 1) begin
      writeback_expect.delete(key);
      wb_seen.delete(key);
      claimed.delete(key);
      free_wb_ids.push_back(key);
      complete(expected.row, KindWriteback);
    end else begin
      wb_seen[key] = 1;
    end
  endtask

  // Each accepted writeback read claims its entry in the next cycle
  task automatic check_claim();
    if (claim_valid) begin
      if (claim_due.size() == 0 || claim_due[0].cycle != cycle ||
          claim_due[0].key != int'(claim_id)) begin
        fail($sformatf("unexpected claim of writeback entry %0d", claim_id));
      end else begin
        claimed[claim_due[0].key] = 1'b1;
        void'(claim_due.pop_front());
      end
    end
    if (claim_due.size() != 0 && claim_due[0].cycle < cycle) begin
      fail($sformatf("no claim of writeback entry %0d", claim_due[0].key));
      void'(claim_due.pop_front());
    end
  endtask

  // Lines an agent has reserved or queued, hits in the pipe included
  function automatic int lines_held(int agent);
    int count = 0;
    foreach (response_expect[key]) begin
      if (key / 256 == agent) count++;
    end
    return count;
  endfunction

  task automatic check_done();
    int key;
    expect_t expected;
    if (!done_valid) return;
    key = int'(done_tracker);
    if (!done_expect.exists(key)) begin
      fail($sformatf("unexpected write done for tracker %0d", key));
      return;
    end
    expected = done_expect[key];
    done_expect.delete(key);
    free_trackers.push_back(key);
    writing[expected.row] = 1'b0;
    if (expected.kind == KindScrub) begin
      // A correctable line is written back clean; anything uncorrectable stays as it was
      if (expected.status[0] < 2 && expected.status[1] < 2) begin
        for (int beat = 0; beat < 2; beat++) begin
          for (int word = 0; word < 4; word++) begin
            flips[expected.row][beat][word] = 0;
          end
        end
        data_flips[expected.row] = '0;
      end
      complete(expected.row, KindScrub);
    end else begin
      complete(expected.row, KindWrite);
    end
  endtask

  task automatic check_event();
    bit found;
    if (!error_event.valid) return;
    events_seen[error_event.kind]++;
    found = 1'b0;
    for (int index = 0; index < event_expect.size(); index++) begin
      if (event_expect[index].kind == error_event.kind &&
          event_expect[index].set == set_t'(error_event.set) &&
          event_expect[index].way == error_event.way &&
          event_expect[index].beat == error_event.beat) begin
        event_expect.delete(index);
        found = 1'b1;
        break;
      end
    end
    if (!found) begin
      fail($sformatf(
           "unexpected error event kind %0d set %0d way %0d beat %0d",
           error_event.kind,
           error_event.set,
           error_event.way,
           error_event.beat
           ));
    end
  endtask

  bit write_array_pick;
  int events_seen[error_kind_e];

  // The router registers the pending port before any logic, because the
  // slice sends the next value of its pending flop. The router model and the
  // latency count read that register, as the router does.
  agent_vec_t pending_q;

  always @(posedge clk) pending_q <= rst_n ? pending : '0;

  // The slice registers the grant, so its pending bit still shows a granted
  // line in the cycle after the grant, and the router model leaves that agent out
  function automatic agent_vec_t grantable();
    agent_vec_t choices;
    choices = pending_q & ~stalled;
    if (grant_set_before >= 0) choices[grant_set_before] = 1'b0;
    return choices;
  endfunction

  function automatic int pick_grant();
    int choices[$];
    agent_vec_t open_agents;
    open_agents = grantable();
    for (int candidate = 0; candidate < NumAgents; candidate++) begin
      if (open_agents[candidate]) choices.push_back(candidate);
    end
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      read_valid <= '0;
      read <= 'x;
      write_valid <= 1'b0;
      write <= 'x;
      grant <= '0;
      granted_last = 1'b0;
      grant_set_last = -1;
      grant_set_before = -1;
      inject <= '0;
      hit_out.valid = 1'b0;
    end else begin
      // Results of the cycle that ends here
      if ($isunknown(read_ready) || $isunknown(write_ready)) begin
        fail($sformatf("read ready %b, write ready %b", read_ready, write_ready));
      end
      check_claim();
      check_rdat();
      check_line();
      check_writeback();
      check_done();
      check_event();

      if (hit_latency_start >= 0 && hit_latency < 0 && pending_q[hit_latency_agent]) begin
        hit_latency = cycle - hit_latency_start - 1;
      end

      // Handshakes
      // Idle payloads are unknown, as a sender's unreset payload register would be
      if (read_valid[1] && read_ready[1]) begin
        accept_read();
        read_valid[1] <= 1'b0;
        read[1] <= 'x;
      end
      if (write_valid && write_ready) begin
        accept_write();
        write_valid <= 1'b0;
        write <= 'x;
      end
      inject <= '0;

      // Port 0: the read leaving the pipe is presented for exactly one cycle
      if (hit_out.valid) begin
        presented[hit_out.row]--;
      end
      hit_out = hit_pipe[LEAD-2];
      read_valid[0] <= hit_out.valid;
      read[0] <= hit_out.valid ? hit_out.op : 'x;
      if (hit_out.valid && hit_latency_start == -2) begin
        hit_latency_start = cycle;
        hit_latency_agent = int'(hit_out.op.header.agent);
      end
      for (int stage = LEAD - 2; stage > 0; stage--) begin
        hit_pipe[stage] = hit_pipe[stage-1];
      end
      hit_pipe[0].valid = 1'b0;
      if (read_ready[0] && $urandom_range(99) < hit_rate) begin
        make_hit(hit_pipe[0]);
      end

      // Router model: registered grants, never in the cycle after its own grant
      grant <= '0;
      grant_set = -1;
      if (!granted_last && grantable() != '0 && $urandom_range(99) < grant_rate) begin
        int agent;
        agent = pick_grant();
        grant <= '{valid: 1'b1, agent: agent_id_t'(agent)};
        grant_agent_q.push_back(agent);
        granted_last = 1'b1;
        grant_set = agent;
      end else begin
        granted_last = 1'b0;
      end
      grant_set_before = grant_set_last;
      grant_set_last = grant_set;

      line_ready <= ($urandom_range(99) < line_ready_rate);
      wb_ready   <= ($urandom_range(99) < wb_ready_rate);

      // New work for the next cycle. An injection pulse goes out in a cycle without a write, and
      // a later pulse replaces an earlier one that has not fired.
      if (!(read_valid[1] && !read_ready[1]) && $urandom_range(99) < read_rate) begin
        make_read();
      end
      if (inject_queue.size() != 0 && !write_valid) begin
        inject_next_write = inject_queue.pop_front();
        inject <= '{
            kind: inject_next_write.kind,
            bit_index: inject_next_write.bit_index,
            word: inject_next_write.word,
            beat: inject_next_write.beat,
            arm: 1'b1
        };
      end else if (!(write_valid && !write_ready) && $urandom_range(99) < write_rate) begin
        if (plain_writes) begin
          make_write(1'b0, 1'b1);
        end else begin
          write_array_pick = ($urandom_range(7) != 0);
          make_write(!write_array_pick || $urandom_range(3) == 0, write_array_pick);
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Sequence; knobs change on the falling edge, so the next rising edge sees them
  // ---------------------------------------------------------------------

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic bit quiet();
    bit busy = hit_out.valid;
    foreach (hit_pipe[stage]) busy |= hit_pipe[stage].valid;
    return !busy && !read_valid[0] && !read_valid[1] && !write_valid &&
        response_expect.size() == 0 && line_expect.size() == 0 && writeback_expect.size() == 0 &&
        done_expect.size() == 0;
  endfunction

  task automatic stop_traffic();
    hit_rate   = 0;
    read_rate  = 0;
    write_rate = 0;
  endtask

  task automatic drain(string phase);
    int waited = 0;
    stop_traffic();
    while (!quiet() && waited < 4000) begin
      @(negedge clk);
      waited++;
    end
    wait_cycles(8);
    if (!quiet()) fail($sformatf("%s: traffic did not drain", phase));
    if (event_expect.size() != 0) begin
      fail($sformatf("%s: %0d expected error events missing", phase, event_expect.size()));
      event_expect.delete();
    end
  endtask

  task automatic reset_reference();
    foreach (hit_pipe[stage]) hit_pipe[stage].valid = 1'b0;
    hit_out.valid = 1'b0;
    response_expect.delete();
    line_expect.delete();
    writeback_expect.delete();
    done_expect.delete();
    event_expect.delete();
    grant_agent_q.delete();
    line_seen.delete();
    wb_seen.delete();
    claim_due.delete();
    claimed.delete();
    free_trackers.delete();
    free_wb_ids.delete();
    inject_queue.delete();
    inject_next_write = '0;
    for (int tracker = 0; tracker < TRACKERS; tracker++) free_trackers.push_back(tracker);
    for (int entry = 0; entry < WbEntries; entry++) free_wb_ids.push_back(entry);
    for (int row = 0; row < Rows; row++) begin
      // A write cut short by reset leaves its row unknown
      if (writing[row]) known[row] = 1'b0;
      writing[row] = 1'b0;
      presented[row] = 0;
      outstanding[row] = 0;
    end
  endtask

  task automatic corrupt_some(int count);
    int corrupted = 0;
    for (int attempt = 0; attempt < 200 && corrupted < count; attempt++) begin
      int row = pool[$urandom_range(PoolRows-1)];
      if (row_idle(row)) begin
        corrupt_row(row, ($urandom_range(3) == 0) ? 2 : 1);
        corrupted++;
      end
    end
  endtask

  function automatic int find_idle_row();
    for (int index = 0; index < PoolRows; index++) begin
      if (row_idle(pool[index])) return pool[index];
    end
    return -1;
  endfunction

  // Present one port-1 read of the forced kind on the forced row and wait for its acceptance
  task automatic one_read(int kind, int row);
    forced_kind = kind;
    forced_row  = row;
    do begin
      read_rate = 100;
      @(negedge clk);
      read_rate = 0;
    end while (!read_valid[1]);
    while (read_valid[1]) @(negedge clk);
    forced_kind = -1;
    forced_row  = -1;
  endtask

  // Present one plain array write on the given row and wait for its acceptance
  task automatic one_write(int row);
    forced_row   = row;
    plain_writes = 1'b1;
    do begin
      write_rate = 100;
      @(negedge clk);
      write_rate = 0;
    end while (!write_valid);
    while (write_valid) @(negedge clk);
    forced_row   = -1;
    plain_writes = 1'b0;
  endtask

  function automatic injection_t injection(inject_kind_e kind, int bit_index, int word, int beat);
    return '{
        kind: kind,
        bit_index: InjectBitW'(bit_index),
        word: 2'(word),
        beat: 1'(beat)
    };
  endfunction

  // Any bit of any word, with the last bit and the check bits drawn more often than their share
  function automatic injection_t random_injection(inject_kind_e kind);
    int bit_index;
    case ($urandom_range(3))
      0: bit_index = WordCodeW - 1;
      1: bit_index = $urandom_range(WordCodeW - 1, WordW);
      default: bit_index = $urandom_range(WordCodeW - 1);
    endcase
    return injection(kind, bit_index, $urandom_range(3), $urandom_range(1));
  endfunction

  // Send the queued injection pulses
  task automatic arm(injection_t first, injection_t second = '0);
    inject_queue.push_back(first);
    if (second.kind != InjectNone) inject_queue.push_back(second);
    while (inject_queue.size() != 0) @(negedge clk);
    wait_cycles(2);
  endtask

  // Read a row once through the line buffer port and return the events it raised
  task automatic read_events(int row, output int corrected, output int uncorrectable);
    int corrected_before, uncorrectable_before;
    corrected_before = events_seen[EvDataCorrected];
    uncorrectable_before = events_seen[EvDataUncorr];
    one_read(KindLine, row);
    drain("injection read");
    corrected = events_seen[EvDataCorrected] - corrected_before;
    uncorrectable = events_seen[EvDataUncorr] - uncorrectable_before;
  endtask

  initial begin
    int start_cycle, start_lines;
    real rate;
    errors = 0;
    cycle = 0;
    hit_latency_start = -1;
    hit_latency = -1;
    forced_row = -1;
    forced_kind = -1;
    plain_writes = 1'b0;
    stalled = '0;
    lines_delivered = 0;
    grant_rate = 100;
    line_ready_rate = 100;
    wb_ready_rate = 100;
    scrub_share = 0;
    poison_share = 25;
    atomic_share = 20;
    singles_checked = 0;
    poisoned_beats = 0;
    alloc_valid = 1'b0;
    alloc = '0;
    release_valid = 1'b0;
    release_request = '0;
    write_old_value = '0;
    stop_traffic();
    read_valid = '0;
    read = 'x;
    write_valid = 1'b0;
    write = 'x;
    grant = '0;
    inject = '0;
    line_ready = 1'b1;
    wb_ready = 1'b1;
    for (int agent = 0; agent < NumAgents; agent++) next_txn[agent] = 0;
    for (int row = 0; row < Rows; row++) begin
      known[row]   = 1'b0;
      writing[row] = 1'b0;
      for (int beat = 0; beat < 2; beat++) begin
        for (int word = 0; word < 4; word++) flips[row][beat][word] = 0;
      end
      data_flips[row] = '0;
    end
    // Pool rows: all sixteen ways of one set, then random rows of every bank
    for (int index = 0; index < PoolRows; index++) begin
      pool[index] = (index < 16) ? (5 * Ways + index) : $urandom_range(Rows - 1);
    end
    reset_reference();

    wait_cycles(5);
    rst_n = 1'b1;

    // Fill the pool rows
    write_rate = 100;
    plain_writes = 1'b1;
    wait_cycles(600);
    drain("fill");
    plain_writes = 1'b0;
    for (int index = 0; index < PoolRows; index++) begin
      if (!known[pool[index]]) fail("fill left a pool row unwritten");
    end

    // Unloaded hit: T4 to pending
    forced_row = pool[3];
    hit_latency_start = -2;
    hit_rate = 100;
    wait_cycles(1);
    hit_rate   = 0;
    forced_row = -1;
    drain("latency");
    $display("unloaded hit: T4 read to the router's pending register in %0d cycles", hit_latency);
    // Macro access register, RAM output register, then the router's pending
    // register raised as beat 0 is decoded
    if (hit_latency != 3)
      fail($sformatf("unloaded hit took %0d cycles to pending, not 3", hit_latency));
    hit_latency_start = -1;

    // Mixed traffic in every bank with backpressure, bit flips and injected errors
    for (int round = 0; round < 12; round++) begin
      hit_rate = 40;
      read_rate = 40;
      write_rate = 25;
      grant_rate = 70;
      line_ready_rate = 60;
      wb_ready_rate = 60;
      scrub_share = 10;
      if (round % 3 == 1) begin
        inject_queue.push_back(random_injection((round % 6 == 1) ? InjectDataDouble : InjectDataSingle));
      end
      wait_cycles(800);
      drain($sformatf("mixed round %0d", round));
      corrupt_some(6);
    end
    scrub_share = 0;
    line_ready_rate = 100;
    wb_ready_rate = 100;
    grant_rate = 100;

    // Read by destination: agent 2 takes nothing while the others keep going. Its lines stop at
    // the cap plus the hits already in the pipe, so the queue never fills and the others' rate
    // holds up long after agent 2 would have taken every line.
    begin
      int most_held, full_seen, late_start;
      most_held = 0;
      full_seen = 0;
      stalled[2] = 1'b1;
      start_lines = lines_delivered;
      hit_rate = 60;
      for (int step = 0; step < 4000; step++) begin
        @(negedge clk);
        if (step == 3000) late_start = lines_delivered;
        if (lines_held(2) > most_held) most_held = lines_held(2);
        if (agent_room[2] == '0) full_seen++;
      end
      rate = real'(lines_delivered - late_start) / 1000.0;
      stop_traffic();
      wait_cycles(100);
      $display("with agent 2 stalled: %0d lines delivered to the others, %0.3f a cycle at the end",
               lines_delivered - start_lines, rate);
      $display("agent 2 held at most %0d lines and was flagged full for %0d cycles", most_held,
               full_seen);
      if (rate < 0.3) fail("other agents stalled behind agent 2");
      if (most_held > AgentLines + LEAD) fail("agent 2 held more lines than its cap allows");
      if (full_seen == 0) fail("agent 2 was never flagged at its line cap");
      if (!pending_q[2]) fail("agent 2 had no line waiting");
      stalled[2] = 1'b0;
      drain("stalled agent");
    end

    // With every agent stalled the response queue fills and read_ready_o[0] drops
    begin
      int low_seen;
      low_seen = 0;
      stalled  = '1;
      hit_rate = 100;
      for (int step = 0; step < 300; step++) begin
        @(negedge clk);
        if (!read_ready[0]) low_seen++;
      end
      stop_traffic();
      if (low_seen == 0) fail("read_ready_o[0] never dropped with a full response queue");
      stalled = '0;
      drain("full response queue");
    end

    // Admitted requests that can return data hold a line of their agent until they retire
    begin
      tracker_alloc_t admit;
      admit = '0;
      admit.request.agent = 7;
      admit.request.req.opcode = OpReadOnce;
      for (int count = 0; count < 8; count++) begin
        admit.tracker = tracker_id_t'(40 + count);
        admit.request.req.opcode = (count % 2 == 0) ? OpReadOnce : OpAtomic;
        alloc_valid <= 1'b1;
        alloc <= admit;
        @(negedge clk);
        alloc_valid <= 1'b0;
        @(negedge clk);
        if (agent_room[7] !== 4'(7 - count)) begin
          fail($sformatf("room %0d after %0d admissions", agent_room[7], count + 1));
        end
      end
      if (agent_room[7] !== '0) fail("agent 7 has room with 8 admitted requests");

      // A response read of an admitted request uses its line: the room stays at zero while
      // the line waits and comes back once the line has left the queue
      stalled[7] = 1'b1;
      forced_agent = 7;
      forced_tracker = 40;
      one_read(KindResponse, find_idle_row());
      forced_agent = -1;
      forced_tracker = -1;
      wait_cycles(20);
      if (agent_room[7] !== 4'd0) fail("a reservation of an admitted request took a second line");
      stalled[7] = 1'b0;
      wait_cycles(40);
      if (agent_room[7] !== 4'd1) fail("the used line did not come back when it left the queue");

      // Requests that never return data, and maintenance, take no line
      admit.tracker = 30;
      admit.request.req.opcode = OpEvictClean;
      alloc_valid <= 1'b1;
      alloc <= admit;
      @(negedge clk);
      admit.tracker = 31;
      admit.request.req.opcode = OpReadShared;
      admit.maint = 1'b1;
      alloc <= admit;
      @(negedge clk);

      // A stash counts for its target
      admit.tracker = 32;
      admit.maint = 1'b0;
      admit.request.agent = IoAgent;
      admit.request.req.opcode = OpWriteStash;
      admit.request.req.stash_target = 4'd5;
      alloc <= admit;
      @(negedge clk);
      alloc_valid <= 1'b0;
      @(negedge clk);
      if (agent_room[IoAgent] !== 4'd8) fail("a stash took a line of the I/O agent");
      if (agent_room[5] !== 4'd7) fail("a stash took no line of its target");
      if (agent_room[7] !== 4'd1) fail("EvictClean or maintenance took a line");

      // Retirement without a reservation gives the lines back, and the tracker that used its
      // line gives nothing back
      for (int count = 0; count < 8; count++) begin
        release_valid <= 1'b1;
        release_request.tracker <= tracker_id_t'(40 + count);
        @(negedge clk);
      end
      release_request.tracker <= tracker_id_t'(32);
      @(negedge clk);
      release_request.tracker <= tracker_id_t'(30);
      @(negedge clk);
      release_valid <= 1'b0;
      @(negedge clk);
      if (agent_room[7] !== 4'd8) fail("agent 7's lines not returned at retirement");
      if (agent_room[5] !== 4'd8) fail("the stash target's line not returned");
    end

    // A write never passes an older read of its row: hold the writeback port so the read waits
    begin
      int row;
      row = find_idle_row();
      wb_ready_rate = 0;
      wait_cycles(2);
      for (int count = 0; count < 3; count++) one_read(KindWriteback, row);
      forced_row   = row;
      plain_writes = 1'b1;
      write_rate   = 100;
      wait_cycles(1);
      write_rate = 0;
      while (write_valid) @(negedge clk);
      forced_row   = -1;
      plain_writes = 1'b0;
      wait_cycles(60);
      if (done_expect.size() != 1) fail("ordering test: the write finished before the older read");
      if (writeback_expect.size() != 3) fail("ordering test: writeback reads did not wait");
      wb_ready_rate = 100;
      drain("write after read");
    end

    // Scrub: a single flip is written back clean, a double flip is left and reported again
    for (int pass = 0; pass < 2; pass++) begin
      int row;
      row = find_idle_row();
      corrupt_row(row, pass + 1);
      for (int repeat_count = 0; repeat_count < 2; repeat_count++) begin
        one_read(KindScrub, row);
        drain("scrub");
      end
      if (pass == 0 && beat_status(row, 0) + beat_status(row, 1) != 0)
        fail("scrub left a correctable row");
      if (pass == 1 && beat_status(row, 0) + beat_status(row, 1) == 0)
        fail("scrub cleared an uncorrectable row");
    end

    // Injection. A single flip is corrected and reported on every read until a scrub rewrites the
    // line, a later arm replaces one that has not fired, and a scrub rewrite leaves the arm
    // for the next write.
    begin
      int row, other, corrected, uncorrectable;
      int double_places[6] = '{0, 62, 63, 64, 70, 71};

      row = find_idle_row();
      arm(injection(InjectDataSingle, 0, 0, 0));
      one_write(row);
      drain("single injection");
      for (int count = 0; count < 3; count++) begin
        read_events(row, corrected, uncorrectable);
        if (corrected != 1 || uncorrectable != 0) begin
          fail($sformatf("read %0d after a single injection: %0d corrected, %0d uncorrectable",
                         count, corrected, uncorrectable));
        end
      end
      one_read(KindScrub, row);
      drain("scrub of an injected line");
      read_events(row, corrected, uncorrectable);
      if (corrected != 0 || uncorrectable != 0) fail("the scrub rewrite left the injected flip");

      row = find_idle_row();
      arm(injection(InjectDataDouble, 3, 1, 0), injection(InjectDataSingle, 70, 2, 1));
      one_write(row);
      drain("double replaced by single");
      read_events(row, corrected, uncorrectable);
      if (corrected != 1 || uncorrectable != 0) fail("a single arm did not replace a double one");
      known[row] = 1'b0;

      row = find_idle_row();
      arm(injection(InjectDataSingle, 64, 0, 0), injection(InjectDataDouble, 5, 1, 1));
      one_write(row);
      drain("single replaced by double");
      read_events(row, corrected, uncorrectable);
      if (corrected != 0 || uncorrectable != 1) fail("a double arm did not replace a single one");
      known[row] = 1'b0;

      row = find_idle_row();
      corrupt_row(row, 1);
      arm(injection(InjectDataSingle, 17, 3, 1));
      one_read(KindScrub, row);
      drain("scrub with an arm pending");
      read_events(row, corrected, uncorrectable);
      if (corrected != 0 || uncorrectable != 0) fail("a scrub rewrite took the injection");
      other = find_idle_row();
      one_write(other);
      drain("write after the scrub");
      read_events(other, corrected, uncorrectable);
      if (corrected != 1 || uncorrectable != 0) fail("the write after a scrub was not injected");
      one_write(other);
      drain("second write");
      read_events(other, corrected, uncorrectable);
      if (corrected != 0 || uncorrectable != 0) fail("one arm injected two writes");

      // Two bits at every kind of place: both data bits, a data bit and a check bit, both check
      // bits, and the last bit with bit 0. The line read and the writeback carry the stored data.
      foreach (double_places[index]) begin
        int beat;
        row = find_idle_row();
        beat = index % 2;
        arm(injection(InjectDataDouble, double_places[index], index % 4, beat));
        one_write(row);
        drain("double injection");
        read_events(row, corrected, uncorrectable);
        if (corrected != 0 || uncorrectable != 1) begin
          fail($sformatf("two bits at %0d: %0d corrected, %0d uncorrectable", double_places[index],
                         corrected, uncorrectable));
        end
        one_read(KindWriteback, row);
        drain("writeback of a double injection");
        known[row] = 1'b0;
      end

      // One bit of each word and beat is corrected on every path and counted once per read
      for (int place = 0; place < 8; place++) begin
        row = find_idle_row();
        arm(injection(InjectDataSingle, (place * 9) % WordCodeW, place % 4, place / 4));
        one_write(row);
        drain("single injection");
        for (int kind = KindResponse; kind <= KindWriteback; kind++) begin
          int corrected_before;
          corrected_before = events_seen[EvDataCorrected];
          one_read(kind, row);
          drain("read of a single injection");
          if (events_seen[EvDataCorrected] - corrected_before != 1) begin
            fail($sformatf("one bit in word %0d beat %0d, read kind %0d: %0d corrections",
                           place % 4, place / 4, kind,
                           events_seen[EvDataCorrected] - corrected_before));
          end
        end
        known[row] = 1'b0;
      end
    end

    // Saturated hits from every agent, on rows without errors
    for (int index = 0; index < PoolRows; index++) begin
      if (beat_status(pool[index], 0) + beat_status(pool[index], 1) != 0) known[pool[index]] = 1'b0;
    end
    hit_rate   = 100;
    grant_rate = 100;
    wait_cycles(200);
    start_cycle = cycle;
    start_lines = lines_delivered;
    wait_cycles(2000);
    rate = real'(lines_delivered - start_lines) / real'(cycle - start_cycle);
    $display("saturated hits: %0.3f lines a cycle (%0.3f beats)", rate, 2.0 * rate);
    if (rate < 0.45) fail($sformatf("hit throughput %0.3f lines a cycle is below 0.45", rate));
    drain("throughput");

    // Reset in mid-traffic, then traffic again from the first cycle after reset
    hit_rate   = 50;
    read_rate  = 40;
    write_rate = 30;
    grant_rate = 60;
    wait_cycles(300);
    rst_n = 1'b0;
    stop_traffic();
    wait_cycles(3);
    reset_reference();
    rst_n = 1'b1;
    hit_rate = 100;
    read_rate = 50;
    write_rate = 30;
    wait_cycles(600);
    drain("after reset");

    // Every bank saw every kind of operation
    for (int bank = 0; bank < 4; bank++) begin
      $display("bank %0d: hits %0d, line reads %0d, writeback reads %0d, scrubs %0d, writes %0d",
               bank, done_per_bank[bank][KindResponse], done_per_bank[bank][KindLine],
               done_per_bank[bank][KindWriteback], done_per_bank[bank][KindScrub],
               done_per_bank[bank][KindWrite]);
      for (int kind = 0; kind < 5; kind++) begin
        if (kind != KindScrub && done_per_bank[bank][kind] == 0) begin
          fail($sformatf("bank %0d saw no operation of kind %0d", bank, kind));
        end
      end
    end

    $display("error events: %0d corrected, %0d uncorrectable", events_seen[EvDataCorrected],
             events_seen[EvDataUncorr]);
    $display("RDAT beats of writes with their error set: %0d", poisoned_beats);
    if (poisoned_beats == 0) fail("no write with its error set was answered");
    $display("single-beat responses checked: %0d", singles_checked);
    if (singles_checked == 0) fail("no single-beat response was checked");
    $display("injections fired: %0d single, %0d double", injected[InjectDataSingle],
             injected[InjectDataDouble]);
    $display("injected data bits: %0d", injected_data_bits);
    if (injected_data_bits == 0) fail("no injection inverted a data bit");
    if (injected[InjectDataSingle] < 5 || injected[InjectDataDouble] < 3) begin
      fail("an injection of the random rounds did not fire");
    end
    if (events_seen[EvDataCorrected] == 0 || events_seen[EvDataUncorr] == 0) begin
      fail("the run saw no corrected or no uncorrectable beat");
    end

    if (errors == 0) begin
      $display("tb_data_ctrl PASSED");
    end else begin
      $display("tb_data_ctrl FAILED with %0d errors", errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    repeat (MaxCycles) @(posedge clk);
    $error("watchdog: %0d cycles", MaxCycles);
    $finish;
  end

endmodule
