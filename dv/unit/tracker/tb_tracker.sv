// Trackers and snoop engine against the reference rules, with random traffic and backpressure

module tb_tracker;
  import smn_pkg::*;
  import smn_slice_pkg::*;

  `include "tb_ref.svh"

  parameter int unsigned TRACKERS = 8;
  parameter int unsigned SERIAL = 400;
  parameter int unsigned PARALLEL = 3000;

  localparam int unsigned SliceIndex = 3;
  localparam int unsigned Timeout = 400;
  localparam int unsigned LowTimeout = 300;
  localparam longint MaxCycles = 600000;

  // ---------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------

  logic clk;
  logic rst_n;

  slice_cfg_t cfg;

  logic alloc_valid;
  tracker_alloc_t alloc;
  logic [TRACKERS-1:0] free;
  logic retire_valid;
  agent_id_t retire_agent;

  lookup_result_t result;
  logic [TRACKERS-1:0] wake;
  logic pass_valid;
  pass_t pass;
  logic pass_ready;
  logic release_valid;
  lock_release_t release_data;

  logic snoop_request_valid;
  snoop_request_t snoop_request;
  logic snoop_request_ready;
  logic snoop_done_valid;
  snoop_done_t snoop_done;

  logic data_write_valid;
  data_write_t data_write;
  logic data_write_ready;
  logic data_write_done_valid;
  tracker_id_t data_write_done_tracker;
  logic data_read_valid;
  data_read_t data_read;
  logic data_read_ready;

  logic mem_read_valid;
  mem_read_t mem_read;
  logic mem_read_ready;
  logic mem_done_valid;
  mem_read_done_t mem_done;

  logic [2:0] linebuf_valid;
  linebuf_write_t [2:0] linebuf;
  logic [2:0] linebuf_ready;
  logic snoop_linebuf_valid;
  linebuf_write_t snoop_linebuf;

  logic wdat_valid;
  slice_wdat_t wdat;
  logic srsp_valid;
  slice_srsp_t srsp;

  agent_vec_t rsp_pending;
  grant_t rsp_grant;
  logic rsp_valid;
  slice_rsp_t rsp;

  core_vec_t snp_pending;
  grant_t snp_grant;
  logic snp_valid;
  slice_snp_t snp;

  logic wb_commit_valid;
  wb_id_t wb_commit_id;
  logic wb_commit_drop;
  logic wb_data_valid;
  wb_data_t wb_data;

  error_event_t tracker_error;
  error_event_t snoop_error;
  core_vec_t [TRACKERS-1:0] snoop_owed_cores;
  logic late_accept_valid;
  tracker_id_t late_accept_tracker;
  logic data_queued_valid;
  rdat_header_t data_queued;

  // Handshakes at the agent ports as the top reports them, and the ones due
  // in the next cycle
  taken_t [NumCores-1:0] snp_taken;
  taken_t [NumAgents-1:0] rsp_taken;
  rdat_taken_t [NumAgents-1:0] rdat_taken;
  taken_t [NumAgents-1:0] rsp_take_next;
  rdat_taken_t [NumAgents-1:0] rdat_take_next;
  logic [TRACKERS-1:0] snoop_take_wait;

  assign linebuf_valid[0] = snoop_linebuf_valid;
  assign linebuf[0] = snoop_linebuf;

  smn_tracker #(
    .TRACKERS         (TRACKERS),
    .SLICE_INDEX      (SliceIndex),
    .RETIRE_READ_CYCLES(128),
    .RETIRE_WRITE_CYCLES(128),
    .RETIRE_ARRAY_WAIT(32)
  ) u_tracker (
    .clk_i                    (clk),
    .rst_ni                   (rst_n),
    .cfg_i                    (cfg),
    .alloc_valid_i            (alloc_valid),
    .alloc_i                  (alloc),
    .free_o                   (free),
    .retire_valid_o           (retire_valid),
    .retire_agent_o           (retire_agent),
    .retire_tracker_o         (),
    .maint_done_o             (),
    .result_i                 (result),
    .wake_i                   (wake),
    .pass_request_valid_o     (pass_valid),
    .pass_request_o           (pass),
    .pass_request_ready_i     (pass_ready),
    .release_valid_o          (release_valid),
    .release_o                (release_data),
    .snoop_request_valid_o    (snoop_request_valid),
    .snoop_request_o          (snoop_request),
    .snoop_request_ready_i    (snoop_request_ready),
    .snoop_done_valid_i       (snoop_done_valid),
    .snoop_done_i             (snoop_done),
    .data_write_valid_o       (data_write_valid),
    .data_write_o             (data_write),
    .data_write_ready_i       (data_write_ready),
    .data_write_done_valid_i  (data_write_done_valid),
    .data_write_done_tracker_i(data_write_done_tracker),
    .data_read_valid_o        (data_read_valid),
    .data_read_o              (data_read),
    .data_read_ready_i        (data_read_ready),
    .mem_read_valid_o         (mem_read_valid),
    .mem_read_o               (mem_read),
    .mem_read_ready_i         (mem_read_ready),
    .mem_read_done_valid_i    (mem_done_valid),
    .mem_read_done_i          (mem_done),
    .linebuf_write_valid_i    (linebuf_valid),
    .linebuf_write_i          (linebuf),
    .linebuf_write_ready_o    (linebuf_ready),
    .wdat_valid_i             (wdat_valid),
    .wdat_i                   (wdat),
    .wdat_take_o              (),
    .wdat_operand_o           (),
    .srsp_valid_i             (srsp_valid),
    .srsp_i                   (srsp),
    .rsp_taken_i              (rsp_taken),
    .rdat_taken_i             (rdat_taken),
    .snoop_take_wait_i        (snoop_take_wait),
    .snoop_owed_cores_i       (snoop_owed_cores),
    .late_accept_valid_i      (late_accept_valid),
    .late_accept_tracker_i    (late_accept_tracker),
    .data_queued_valid_i      (data_queued_valid),
    .data_queued_i            (data_queued),
    .rsp_pending_o            (rsp_pending),
    .rsp_grant_i              (rsp_grant),
    .rsp_valid_o              (rsp_valid),
    .rsp_o                    (rsp),
    .wb_commit_valid_o        (wb_commit_valid),
    .wb_commit_id_o           (wb_commit_id),
    .wb_commit_drop_o         (wb_commit_drop),
    .wb_done_valid_i          (1'b0),
    .wb_done_i                ('0),
    .wb_request_valid_o       (),
    .wb_request_o             (),
    .wb_request_ready_i       (1'b0),
    .wb_request_id_i          ('0),
    .error_event_o            (tracker_error)
  );

  smn_snoop_engine #(
    .TRACKERS   (TRACKERS),
    .SLICE_INDEX(SliceIndex)
  ) u_snoop (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .cfg_i                (cfg),
    .request_valid_i      (snoop_request_valid),
    .request_i            (snoop_request),
    .request_ready_o      (snoop_request_ready),
    .done_valid_o         (snoop_done_valid),
    .done_o               (snoop_done),
    .snp_pending_o        (snp_pending),
    .snp_grant_i          (snp_grant),
    .snp_valid_o          (snp_valid),
    .snp_o                (snp),
    .srsp_valid_i         (srsp_valid),
    .srsp_i               (srsp),
    .wdat_valid_i         (wdat_valid),
    .wdat_i               (wdat),
    .snp_taken_i          (snp_taken),
    .take_wait_o          (snoop_take_wait),
    .linebuf_write_valid_o(snoop_linebuf_valid),
    .linebuf_write_o      (snoop_linebuf),
    .wb_data_valid_o      (wb_data_valid),
    .wb_data_o            (wb_data),
    .owed_cores_o         (snoop_owed_cores),
    .late_accept_valid_o  (late_accept_valid),
    .late_accept_tracker_o(late_accept_tracker),
    .error_event_o        (snoop_error)
  );

  initial begin
    clk = 1'b0;
    forever #2 clk = ~clk;
  end

  // ---------------------------------------------------------------------
  // Transactions
  // ---------------------------------------------------------------------

  typedef enum int {
    CovReadArray,
    CovSharedSnoopClean,
    CovSharedSnoopDirty,
    CovOwnerGone,
    CovUniqueSnoopShared,
    CovUniqueSnoopDirty,
    CovCleanUniqueUpgrade,
    CovCleanUniqueAsRead,
    CovReadOnceHit,
    CovReadOnceSnoop,
    CovReadOnceMiss,
    CovEvictClean,
    CovEvictStale,
    CovWriteBack,
    CovWriteBackStale,
    CovMissNoVictim,
    CovVictimHolders,
    CovVictimArray,
    CovVictimSnoopData,
    CovVictimArrayAfterSnoop,
    CovMemError,
    CovStashFromCore,
    CovIoProtocol,
    CovWrongCore,
    CovReservedOpcode,
    CovTagError,
    CovPark,
    CovReplay,
    CovAckTimeout,
    CovWdatTimeout,
    CovSnoopTimeout,
    CovSnoopDataLost,
    CovTimeoutLowered,
    CovLateAck,
    CovLateWdat,
    CovLateAnswer,
    CovStrayWdat,
    CovStraySrsp,
    CovStrayPair,
    CovRepeatedBeat,
    CovSnoopStrayPair,
    CovCount
  } cover_e;

  int unsigned coverage[CovCount];

  class Txn;
    int id;
    int tracker;

    // Request and lookup
    opcode_e opcode;
    agent_id_t agent;
    core_id_t core_id;
    bit wrong_core;
    class_id_t cls;
    txn_id_t txn_id;
    line_addr_t line;
    set_t set;
    way_t way;
    bit hit;
    bit tag_error;
    dir_entry_t entry;
    dir_action_t action;
    bit error_flow;
    outcome_e final_outcome;
    bit victim_valid;
    line_addr_t victim_line;
    dir_entry_t victim_entry;
    bit victim_wb;
    wb_id_t victim_wb_id;
    int parks_left;

    // Agent and memory behaviour
    bit mem_error;
    bit ack_never;
    bit wdat_never;
    priv_state_e answer_state[NumCores];
    bit answer_data[NumCores];
    bit answer_never[NumCores];
    bit silent_data[NumCores];
    bit data_lost[NumCores];

    // Expected
    bit exp_snoop;
    snoop_request_t exp_snoop_request;
    bit dirty;
    bit snoop_timeout;
    core_vec_t kept;
    bit exp_mem;
    bit exp_read;
    data_dest_e exp_read_dest;
    bit exp_write;
    bit exp_write_array;
    bit exp_write_respond;
    bit exp_write_error;
    priv_state_e exp_write_state;
    line_t exp_write_data;
    bit exp_rsp;
    rsp_kind_e exp_rsp_kind;
    priv_state_e exp_rsp_state;
    resp_err_e exp_rsp_err;
    bit exp_commit;
    bit exp_commit_drop;
    bit exp_complete;
    way_update_t exp_update;
    bit exp_ack;
    bit keep_way;
    bit exp_record;

    // Seen
    bit lookup_done;
    bit seen_snoop_request;
    core_vec_t snp_seen;
    bit snoop_done_seen;
    bit seen_mem;
    bit mem_done_sent;
    bit seen_read;
    bit seen_write;
    bit write_done_sent;
    bit seen_rsp;
    bit seen_commit;
    bit seen_complete;
    bit complete_result_sent;
    bit response_seen;
    bit released;
    bit ack_sent;
    bit record_seen;
    longint wait_start;
  endclass

  Txn active[TRACKERS];
  bit quarantine[TRACKERS];
  int unsigned next_id;
  longint cycle;
  int unsigned errors;
  int unsigned finished;

  // Expected error records
  int unsigned exp_tracker_timeouts;
  int unsigned exp_tracker_protocol;
  int unsigned exp_snoop_timeouts;
  int unsigned exp_snoop_protocol;
  int unsigned got_tracker_timeouts;
  int unsigned got_tracker_protocol;
  int unsigned got_snoop_timeouts;
  int unsigned got_snoop_protocol;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("[%0d] ERROR %s", cycle, message);
    end
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic line_addr_t random_line();
    return line_addr_t'({$urandom, $urandom});
  endfunction

  function automatic core_id_t random_core_except(agent_id_t agent);
    core_id_t core;
    do begin
      core = core_id_t'($urandom);
    end while (agent < AgentW'(NumCores) && core == agent[CoreW-1:0]);
    return core;
  endfunction

  // Holders that a line may have, as the directory would keep them
  typedef enum int {
    HoldNone,
    HoldShared,
    HoldSharedMine,
    HoldOwnerOther,
    HoldOwnerMine
  } holding_e;

  function automatic dir_entry_t make_entry(holding_e holding, agent_id_t agent);
    dir_entry_t entry;
    int count;
    entry = '0;
    entry.tag = tag_t'($urandom);
    entry.state = chance(40) ? LlcDirty : LlcClean;
    entry.cls = class_id_t'($urandom);
    entry.rrpv = rrpv_t'($urandom);
    case (holding)
      HoldShared, HoldSharedMine: begin
        count = $urandom_range(1, 3);
        for (int i = 0; i < count; i++) begin
          entry.core_valid[random_core_except(agent)] = 1'b1;
        end
        if (holding == HoldSharedMine) entry.core_valid |= ref_core_bit(agent);
      end
      HoldOwnerOther: begin
        entry.owner_valid = 1;
        entry.owner = random_core_except(agent);
        entry.core_valid = core_vec_t'(1) << entry.owner;
      end
      HoldOwnerMine: begin
        entry.owner_valid = 1;
        entry.owner = agent[CoreW-1:0];
        entry.core_valid = core_vec_t'(1) << entry.owner;
      end
      default: ;
    endcase
    return entry;
  endfunction

  // How a snooped core answers: an owner may have dirty data, may already
  // have evicted the line, or may have its writeback crossing the snoop
  function automatic void choose_answers(Txn x, dir_entry_t entry, snp_kind_e kind,
                                         core_vec_t cores, bit allow_never);
    bit owner_dirty;
    owner_dirty = chance(50);
    for (int c = 0; c < NumCores; c++) begin
      x.answer_state[c] = PrivI;
      x.answer_data[c] = 0;
      x.answer_never[c] = 0;
      x.silent_data[c] = 0;
      x.data_lost[c] = 0;
      if (!cores[c]) continue;
      if (entry.owner_valid && entry.owner == core_id_t'(c)) begin
        x.answer_data[c] = owner_dirty;
        if (kind == SnpShared) begin
          x.answer_state[c] = chance(20) ? PrivI : PrivS;
        end
      end
      // A core that never answers may still send its data, which must then
      // count for nothing
      if (allow_never && chance(3)) begin
        x.answer_never[c] = 1;
        x.silent_data[c] = x.answer_data[c] && chance(50);
        x.answer_data[c] = 0;
      end else if (allow_never && x.answer_data[c] && chance(6)) begin
        // The answer announces data that never comes: the core counts as
        // having answered I
        x.data_lost[c] = 1;
      end
    end
  endfunction

  // Writeback entries are unique among the transactions in flight
  function automatic wb_id_t free_wb_id();
    bit used;
    wb_id_t id;
    do begin
      id = wb_id_t'($urandom_range(0, WbEntries - 1));
      used = 0;
      for (int t = 0; t < TRACKERS; t++) begin
        if (active[t] != null && active[t].victim_wb && active[t].victim_wb_id == id) used = 1;
      end
    end while (used);
    return id;
  endfunction

  // Draw one transaction and work out what the slice must do with it
  function automatic Txn draw(int tracker);
    Txn x;
    int pick;
    holding_e holding;
    bit allocate;
    core_vec_t mine;
    x = new();
    x.id = next_id++;
    x.tracker = tracker;
    x.wait_start = -1;
    x.cls = class_id_t'($urandom);
    x.txn_id = txn_id_t'($urandom);
    x.line = random_line();
    x.set = set_t'($urandom);
    x.way = way_t'($urandom);
    x.agent = agent_id_t'($urandom_range(0, NumCores - 1));
    // An agent reuses a transaction ID only after its data has reached the
    // response queue
    while (link_pending(x.agent, x.txn_id)) x.txn_id = txn_id_t'($urandom);
    x.parks_left = chance(20) ? $urandom_range(1, 2) : 0;

    pick = $urandom_range(0, 99);
    if (pick < 18) x.opcode = OpReadShared;
    else if (pick < 33) x.opcode = OpReadUnique;
    else if (pick < 45) x.opcode = OpCleanUnique;
    else if (pick < 57) x.opcode = OpReadOnce;
    else if (pick < 70) x.opcode = OpEvictClean;
    else if (pick < 88) x.opcode = OpWriteBackDirty;
    else if (pick < 91) x.opcode = OpWriteStash;
    else if (pick < 93) x.opcode = opcode_e'($urandom_range(10, 15));
    else x.opcode = opcode_e'($urandom_range(0, 5));
    if (x.opcode == OpReadOnce && chance(30)) x.agent = agent_id_t'(IoAgent);
    if (pick >= 91 && chance(40)) x.agent = agent_id_t'(IoAgent);
    mine = ref_core_bit(x.agent);

    // A core port must carry its own core ID; the I/O port's is ignored
    x.wrong_core = x.agent != agent_id_t'(IoAgent) && chance(3);
    if (x.agent == agent_id_t'(IoAgent)) x.core_id = core_id_t'($urandom);
    else if (x.wrong_core) x.core_id = random_core_except(x.agent);
    else x.core_id = x.agent[CoreW-1:0];

    x.hit = chance(60);
    case (x.opcode)
      OpReadShared, OpReadOnce: holding = holding_e'($urandom_range(HoldNone, HoldOwnerOther));
      OpReadUnique: holding = holding_e'($urandom_range(HoldNone, HoldOwnerOther));
      OpCleanUnique: holding = chance(60) ? HoldSharedMine : holding_e'($urandom_range(HoldNone, HoldOwnerOther));
      OpEvictClean: holding = chance(70) ? (chance(50) ? HoldSharedMine : HoldOwnerMine) : HoldShared;
      OpWriteBackDirty: holding = chance(75) ? HoldOwnerMine : holding_e'($urandom_range(HoldNone, HoldOwnerOther));
      default: holding = holding_e'($urandom_range(HoldNone, HoldOwnerOther));
    endcase
    if (x.opcode == OpReadShared || x.opcode == OpReadOnce) begin
      if (holding == HoldSharedMine) holding = HoldShared;
    end
    if (x.agent == agent_id_t'(IoAgent) && holding inside {HoldSharedMine, HoldOwnerMine}) begin
      holding = HoldShared;
    end
    if (x.opcode inside {OpWriteBackDirty, OpEvictClean} && holding inside {HoldOwnerMine, HoldSharedMine}) begin
      x.hit = chance(90);
    end
    x.entry = make_entry(holding, x.agent);
    x.tag_error = !x.hit && chance(6);
    x.action = ref_decide(x.opcode, x.agent, x.cls, x.hit, x.entry, x.tag_error, x.wrong_core);
    x.error_flow = x.action.error;
    x.exp_record = x.action.error && x.action.err == ErrProtocol;
    x.final_outcome = (x.tag_error && !x.hit) ? OutcomeError
        : (x.action.error && chance(50)) ? OutcomeError : OutcomeDone;
    allocate = x.action.allocate && !x.error_flow;

    // Victim of an allocating miss
    x.victim_line = '0;
    x.victim_entry = '0;
    x.victim_wb = 0;
    x.victim_wb_id = '0;
    x.victim_valid = allocate && chance(75);
    if (x.victim_valid) begin
      x.victim_line = random_line();
      x.victim_entry = make_entry(holding_e'($urandom_range(HoldNone, HoldOwnerOther)),
                                  agent_id_t'(IoAgent));
      x.victim_wb = x.victim_entry.state == LlcDirty || x.victim_entry.owner_valid;
      x.victim_wb_id = free_wb_id();
    end

    x.mem_error = x.action.read_memory && !x.error_flow && chance(6);
    x.ack_never = x.action.expect_ack && !x.error_flow && chance(2);
    x.wdat_never = x.action.want_wdat && !x.error_flow && chance(4);

    // Snoops
    x.exp_snoop = 0;
    x.exp_snoop_request = '0;
    if (!x.error_flow && x.hit && x.action.snoop) begin
      x.exp_snoop = 1;
      x.exp_snoop_request = '{tracker: tracker_id_t'(tracker), kind: x.action.snoop_kind,
                              line_addr: x.line, cores: x.action.snoop_mask,
                              sink: SinkLineBuffer, wb_id: '0, opcode: x.opcode};
      choose_answers(x, x.entry, x.action.snoop_kind, x.action.snoop_mask, 1);
    end else if (x.victim_valid && x.victim_entry.core_valid != '0) begin
      x.exp_snoop = 1;
      x.exp_snoop_request = '{tracker: tracker_id_t'(tracker), kind: SnpInvalidate,
                              line_addr: x.victim_line, cores: x.victim_entry.core_valid,
                              sink: x.victim_wb ? SinkWriteback : SinkDrop,
                              wb_id: x.victim_wb ? x.victim_wb_id : '0, opcode: x.opcode};
      choose_answers(x, x.victim_entry, SnpInvalidate, x.victim_entry.core_valid, 1);
    end else begin
      choose_answers(x, x.entry, SnpInvalidate, '0, 0);
    end
    x.dirty = 0;
    x.kept = '0;
    x.snoop_timeout = 0;
    for (int c = 0; c < NumCores; c++) begin
      if (!x.exp_snoop || !x.exp_snoop_request.cores[c]) continue;
      if (x.answer_never[c] || x.data_lost[c]) x.snoop_timeout = 1;
      if (x.answer_data[c] && !x.data_lost[c]) x.dirty = 1;
      if (x.answer_state[c] == PrivS && !x.answer_never[c] && !x.data_lost[c]) x.kept[c] = 1;
    end
    finish_expectations(x);
    return x;
  endfunction

  function automatic void finish_expectations(Txn x);
    bit snoop_hit;
    bit victim_snoop;
    bit victim_read;
    bit hit_data;
    snoop_hit = !x.error_flow && x.hit && x.action.snoop;
    victim_snoop = x.victim_valid && x.victim_entry.core_valid != '0;
    victim_read = x.victim_valid && x.victim_entry.state == LlcDirty && !(victim_snoop && x.dirty);
    hit_data = snoop_hit && !x.action.send_comp;

    x.exp_mem = !x.error_flow && !x.hit && x.action.read_memory;
    x.exp_read = victim_read || (hit_data && !x.dirty);
    x.exp_read_dest = victim_read ? DestWriteback : DestResponse;

    x.exp_write = 0;
    x.exp_write_data = '0;
    if (x.exp_mem) begin
      x.exp_write = 1;
      x.exp_write_array = x.action.allocate && !x.mem_error;
      x.exp_write_respond = 1;
      x.exp_write_error = x.mem_error;
      x.exp_write_state = x.mem_error ? PrivI : x.action.grant;
      if (!x.mem_error) x.exp_write_data = {ref_mem_beat(x.line, 1), ref_mem_beat(x.line, 0)};
    end else if (snoop_hit && x.dirty) begin
      x.exp_write = 1;
      x.exp_write_array = 1;
      x.exp_write_respond = hit_data;
      x.exp_write_error = 0;
      x.exp_write_state = x.action.grant;
      for (int c = 0; c < NumCores; c++) begin
        if (x.exp_snoop_request.cores[c] && x.answer_data[c] && !x.data_lost[c]) begin
          x.exp_write_data = {ref_snoop_beat(x.line, core_id_t'(c), 1),
                              ref_snoop_beat(x.line, core_id_t'(c), 0)};
        end
      end
    end else if (!x.error_flow && x.action.want_wdat && !x.wdat_never) begin
      x.exp_write = 1;
      x.exp_write_array = 1;
      x.exp_write_respond = 0;
      x.exp_write_error = 0;
      x.exp_write_state = x.action.grant;
      x.exp_write_data = {ref_wdat_beat(x.line, 1), ref_wdat_beat(x.line, 0)};
    end

    x.exp_rsp = x.error_flow || x.action.send_comp || x.action.want_wdat;
    x.exp_rsp_kind = (!x.error_flow && x.action.want_wdat) ? RspDbidResp : RspComp;
    x.exp_rsp_state = (x.error_flow || x.action.want_wdat) ? PrivI : x.action.grant;
    x.exp_rsp_err = x.error_flow ? x.action.err : ErrNone;

    x.exp_commit = x.victim_valid && x.victim_wb;
    x.exp_commit_drop = !(victim_snoop && x.dirty) && x.victim_entry.state != LlcDirty;

    x.exp_complete = 0;
    x.exp_update = '0;
    if (snoop_hit && (x.dirty
        || (x.action.snoop_mask & ~x.kept & x.action.new_entry.core_valid) != '0)) begin
      x.exp_complete = 1;
      x.exp_update.state = x.dirty ? LlcDirty : x.action.new_entry.state;
      x.exp_update.core_valid = x.action.new_entry.core_valid & ~(x.action.snoop_mask & ~x.kept);
      x.exp_update.owner_valid = x.action.new_entry.owner_valid;
      x.exp_update.owner = x.action.new_entry.owner;
    end
    // Write data that timed out leaves the line's data and state alone
    if (!x.error_flow && x.action.want_wdat && x.wdat_never) begin
      x.exp_complete = 1;
      x.exp_update.state = x.entry.state;
      x.exp_update.core_valid = x.action.new_entry.core_valid;
      x.exp_update.owner_valid = x.action.new_entry.owner_valid;
      x.exp_update.owner = x.action.new_entry.owner;
    end
    if (x.exp_mem && x.action.allocate && x.mem_error) begin
      x.exp_complete = 1;
      x.exp_update = '{state: LlcInvalid, core_valid: '0, owner_valid: 1'b0, owner: '0};
    end

    x.exp_ack = !x.error_flow && x.action.expect_ack;
    x.keep_way = (x.final_outcome == OutcomeDone)
        && (x.hit || (x.action.allocate && !x.error_flow)) && !(x.action.allocate && x.mem_error);
  endfunction

  function automatic void note_coverage(Txn x);
    bit victim_snoop;
    victim_snoop = x.victim_valid && x.victim_entry.core_valid != '0;
    if (x.parks_left > 0) coverage[CovPark]++;
    if (x.error_flow) begin
      if (x.wrong_core) coverage[CovWrongCore]++;
      else if (int'(x.opcode) > 9) coverage[CovReservedOpcode]++;
      else if (x.opcode == OpWriteStash) coverage[CovStashFromCore]++;
      else if (x.action.err == ErrProtocol) coverage[CovIoProtocol]++;
      else if (x.action.err == ErrTag) coverage[CovTagError]++;
      return;
    end
    if (x.hit && x.action.read_array && x.opcode != OpReadOnce) coverage[CovReadArray]++;
    if (x.hit && x.opcode == OpReadShared && x.action.snoop) begin
      if (x.dirty) coverage[CovSharedSnoopDirty]++;
      else coverage[CovSharedSnoopClean]++;
      if (x.kept == '0) coverage[CovOwnerGone]++;
    end
    if (x.hit && x.opcode == OpReadUnique && x.action.snoop) begin
      if (x.dirty) coverage[CovUniqueSnoopDirty]++;
      else coverage[CovUniqueSnoopShared]++;
    end
    if (x.opcode == OpCleanUnique && x.action.send_comp) coverage[CovCleanUniqueUpgrade]++;
    if (x.opcode == OpCleanUnique && !x.action.send_comp) coverage[CovCleanUniqueAsRead]++;
    if (x.opcode == OpReadOnce && x.hit && !x.action.snoop) coverage[CovReadOnceHit]++;
    if (x.opcode == OpReadOnce && x.hit && x.action.snoop) coverage[CovReadOnceSnoop]++;
    if (x.opcode == OpReadOnce && !x.hit) coverage[CovReadOnceMiss]++;
    if (x.opcode == OpEvictClean && x.action.write_way) coverage[CovEvictClean]++;
    if (x.opcode == OpEvictClean && !x.action.write_way) coverage[CovEvictStale]++;
    if (x.opcode == OpWriteBackDirty && x.action.want_wdat) coverage[CovWriteBack]++;
    if (x.opcode == OpWriteBackDirty && !x.action.want_wdat) coverage[CovWriteBackStale]++;
    if (x.action.allocate && !x.victim_valid) coverage[CovMissNoVictim]++;
    if (victim_snoop) coverage[CovVictimHolders]++;
    if (x.victim_valid && !victim_snoop && x.victim_entry.state == LlcDirty) coverage[CovVictimArray]++;
    if (victim_snoop && x.dirty) coverage[CovVictimSnoopData]++;
    if (victim_snoop && !x.dirty && x.victim_entry.state == LlcDirty) begin
      coverage[CovVictimArrayAfterSnoop]++;
    end
    if (x.mem_error) coverage[CovMemError]++;
    if (x.ack_never) coverage[CovAckTimeout]++;
    if (x.wdat_never) coverage[CovWdatTimeout]++;
    if (x.snoop_timeout) coverage[CovSnoopTimeout]++;
    for (int c = 0; c < NumCores; c++) begin
      if (x.exp_snoop && x.exp_snoop_request.cores[c] && x.data_lost[c]) coverage[CovSnoopDataLost]++;
    end
  endfunction

  // ---------------------------------------------------------------------
  // Scheduled inputs
  // ---------------------------------------------------------------------

  typedef struct {
    longint due;
    lookup_result_t result;
  } result_item_t;

  typedef struct {
    longint due;
    slice_srsp_t srsp;
  } srsp_item_t;

  typedef struct {
    longint due;
    slice_wdat_t wdat;
  } wdat_item_t;

  typedef struct {
    longint due;
    linebuf_write_t beat;
  } beat_item_t;

  typedef struct {
    longint due;
    int tracker;
  } tracker_item_t;

  typedef struct {
    longint due;
    mem_read_done_t done;
  } mem_done_item_t;

  // Beat 0 of a response line reaching the response queue
  typedef struct {
    longint due;
    rdat_header_t header;
    Txn txn;
  } link_item_t;

  result_item_t result_queue[$];
  srsp_item_t srsp_queue[$];
  wdat_item_t wdat_queue[$];
  beat_item_t beat_queue[$];
  tracker_item_t write_done_queue[$];
  tracker_item_t wake_queue[$];
  mem_done_item_t mem_done_queue[$];
  link_item_t link_queue[$];
  int beat_presented;

  function automatic lookup_result_t lookup_for(Txn x);
    lookup_result_t r;
    r = '0;
    r.valid = 1;
    r.kind = PassLookup;
    r.tracker = tracker_id_t'(x.tracker);
    r.opcode = x.opcode;
    r.line_addr = x.line;
    r.set = x.set;
    r.agent = x.agent;
    r.cls = x.cls;
    if (x.parks_left > 0) begin
      case ($urandom_range(0, 2))
        0: r.outcome = OutcomePark;
        1: r.outcome = OutcomeParkWay;
        default: r.outcome = OutcomeReplay;
      endcase
      r.park_holder = '{wb: 1'b0, id: tracker_id_t'($urandom)};
      r.park_line = random_line();
      return r;
    end
    r.outcome = x.final_outcome;
    r.hit = x.hit;
    r.way = x.way;
    r.old_entry = x.entry;
    r.action = x.action;
    r.victim_valid = x.victim_valid;
    r.victim_line = x.victim_line;
    r.victim_entry = x.victim_entry;
    r.victim_wb = x.victim_wb;
    r.victim_wb_id = x.victim_wb_id;
    return r;
  endfunction

  function automatic void schedule_result(lookup_result_t r, longint due);
    result_queue.push_back('{due: due, result: r});
  endfunction

  function automatic void schedule_ack(Txn x, longint after);
    slice_srsp_t item;
    if (x.exp_ack && x.ack_never && !x.response_seen) begin
      x.response_seen = 1;
      x.wait_start = cycle;
      return;
    end
    if (!x.exp_ack || x.ack_never || x.response_seen) return;
    x.response_seen = 1;
    item = '0;
    item.srsp.kind = SrspCompAck;
    item.srsp.slice = slice_id_t'(SliceIndex);
    item.srsp.handle = '{snoop: 1'b0, tracker: tracker_id_t'(x.tracker)};
    item.core = x.agent[CoreW-1:0];
    srsp_queue.push_back('{due: cycle + after + $urandom_range(1, 20), srsp: item});
  endfunction

  // Data for the requester reaches the response queue some cycles after its
  // read or write is taken, and only then may the CompAck wait start
  function automatic void schedule_link(Txn x, longint after, rdat_header_t header);
    link_queue.push_back('{due: cycle + after + $urandom_range(1, 12), header: header, txn: x});
  endfunction

  function automatic bit link_pending(agent_id_t agent, txn_id_t txn_id);
    foreach (link_queue[i]) begin
      if (link_queue[i].header.agent == agent && link_queue[i].header.txn_id == txn_id) return 1;
    end
    return 0;
  endfunction

  function automatic rdat_header_t response_header(Txn x);
    rdat_header_t header;
    header = '0;
    header.agent = x.agent;
    header.txn_id = x.txn_id;
    header.handle = own_handle(x);
    header.state = x.action.grant;
    return header;
  endfunction

  // Snoop answer of one core, with its data before or after the answer
  function automatic void schedule_answer(Txn x, int core, int slot);
    slice_srsp_t item;
    slice_wdat_t beat;
    if (x.answer_never[core]) begin
      if (x.silent_data[core]) begin
        for (int b = 0; b < 2; b++) begin
          beat = '0;
          beat.wdat.data = ref_snoop_beat(x.exp_snoop_request.line_addr, core_id_t'(core), b[0]);
          beat.wdat.beat = b[0];
          beat.wdat.slice = slice_id_t'(SliceIndex);
          beat.wdat.handle = '{snoop: 1'b1, tracker: tracker_id_t'(slot)};
          beat.agent = agent_id_t'(core);
          wdat_queue.push_back('{due: cycle + $urandom_range(1, 30), wdat: beat});
        end
      end
      return;
    end
    item = '0;
    item.srsp.kind = SrspSnoop;
    item.srsp.slice = slice_id_t'(SliceIndex);
    item.srsp.handle = '{snoop: 1'b1, tracker: tracker_id_t'(slot)};
    item.srsp.state = x.answer_state[core];
    item.srsp.data_follows = x.answer_data[core];
    item.core = core_id_t'(core);
    srsp_queue.push_back('{due: cycle + $urandom_range(1, 30), srsp: item});
    if (x.answer_data[core] && !x.data_lost[core]) begin
      for (int b = 0; b < 2; b++) begin
        beat = '0;
        beat.wdat.data = ref_snoop_beat(x.exp_snoop_request.line_addr, core_id_t'(core), b[0]);
        beat.wdat.beat = b[0];
        beat.wdat.slice = slice_id_t'(SliceIndex);
        beat.wdat.handle = '{snoop: 1'b1, tracker: tracker_id_t'(slot)};
        beat.agent = agent_id_t'(core);
        wdat_queue.push_back('{due: cycle + $urandom_range(1, 30), wdat: beat});
      end
    end
  endfunction

  function automatic void schedule_wdat(Txn x);
    slice_wdat_t beat;
    longint due;
    if (x.wdat_never) return;

    // Now and then beat 0 comes twice, the copy with other data, before beat 1;
    // the copy is unexpected and must not reach the line
    if (chance(4)) begin
      due = cycle + $urandom_range(1, 10);
      for (int k = 0; k < 3; k++) begin
        beat = '0;
        beat.wdat.beat = (k == 2);
        beat.wdat.data = (k == 1) ? ~ref_wdat_beat(x.line, 1'b0) : ref_wdat_beat(x.line, beat.wdat.beat);
        beat.wdat.slice = slice_id_t'(SliceIndex);
        beat.wdat.handle = '{snoop: 1'b0, tracker: tracker_id_t'(x.tracker)};
        beat.agent = x.agent;
        wdat_queue.push_back('{due: due + k * 2, wdat: beat});
      end
      exp_tracker_protocol++;
      coverage[CovRepeatedBeat]++;
      return;
    end
    for (int b = 0; b < 2; b++) begin
      beat = '0;
      beat.wdat.data = ref_wdat_beat(x.line, b[0]);
      beat.wdat.beat = b[0];
      beat.wdat.slice = slice_id_t'(SliceIndex);
      beat.wdat.handle = '{snoop: 1'b0, tracker: tracker_id_t'(x.tracker)};
      beat.agent = x.agent;
      wdat_queue.push_back('{due: cycle + $urandom_range(1, 20), wdat: beat});
    end
  endfunction

  // ---------------------------------------------------------------------
  // Observation
  // ---------------------------------------------------------------------

  function automatic handle_t own_handle(Txn x);
    return '{snoop: 1'b0, tracker: tracker_id_t'(x.tracker)};
  endfunction

  function automatic Txn owner_of(int tracker, string what);
    if (tracker >= TRACKERS || active[tracker] == null) begin
      fail($sformatf("%s for tracker %0d, which has no transaction", what, tracker));
      return null;
    end
    return active[tracker];
  endfunction

  function automatic void check_release();
    Txn x;
    int t;
    t = int'(release_data.tracker);
    x = owner_of(t, "release");
    if (x == null) return;
    if (!x.lookup_done) fail($sformatf("txn %0d released before its lookup", x.id));
    if (x.exp_snoop && !x.snoop_done_seen) fail($sformatf("txn %0d released with a snoop open", x.id));
    if (x.exp_snoop && x.snp_seen != x.exp_snoop_request.cores) begin
      fail($sformatf("txn %0d snooped %h, expected %h", x.id, x.snp_seen, x.exp_snoop_request.cores));
    end
    if (x.exp_mem && !x.mem_done_sent) fail($sformatf("txn %0d released before memory", x.id));
    if (x.exp_read != x.seen_read) fail($sformatf("txn %0d array read %0d, expected %0d", x.id, x.seen_read, x.exp_read));
    if (x.exp_write != x.seen_write) fail($sformatf("txn %0d data write %0d, expected %0d", x.id, x.seen_write, x.exp_write));
    if (x.exp_write && !x.write_done_sent) fail($sformatf("txn %0d released before its data write is done", x.id));
    // Only a final Comp may still wait for its grant after the release
    if (x.exp_rsp && !x.seen_rsp && x.exp_rsp_kind != RspComp) begin
      fail($sformatf("txn %0d released before its DBIDResp", x.id));
    end
    if (x.exp_commit != x.seen_commit) fail($sformatf("txn %0d commit %0d, expected %0d", x.id, x.seen_commit, x.exp_commit));
    if (x.exp_complete != x.seen_complete) fail($sformatf("txn %0d completion pass %0d, expected %0d", x.id, x.seen_complete, x.exp_complete));
    if (x.exp_complete && !x.complete_result_sent) fail($sformatf("txn %0d released before its completion pass", x.id));
    if (x.exp_ack && !x.ack_never && !x.ack_sent) fail($sformatf("txn %0d released before CompAck", x.id));
    if (release_data.keep_way != x.keep_way) fail($sformatf("txn %0d keep_way %0d, expected %0d", x.id, release_data.keep_way, x.keep_way));
    if (x.exp_record) exp_tracker_protocol++;
    x.released = 1;
  endfunction

  // The tracker retires toward its agent once its final RSP has left. The
  // retirement names only the agent, so any released transaction of that
  // agent whose RSP is out may take it, one whose record has been logged
  // first.
  function automatic void check_retire();
    Txn x;
    int t;
    int unrecorded;
    t = -1;
    unrecorded = -1;
    for (int i = 0; i < TRACKERS; i++) begin
      if (active[i] != null && active[i].released && active[i].agent == retire_agent
          && (!active[i].exp_rsp || active[i].seen_rsp)) begin
        if (active[i].exp_record && !active[i].record_seen) begin
          if (unrecorded < 0) unrecorded = i;
        end else if (t < 0) begin
          t = i;
        end
      end
    end
    // The record may leave after the release, but never after the retirement
    if (t < 0 && unrecorded >= 0) begin
      fail($sformatf("txn %0d illegal request retired without its record", active[unrecorded].id));
      t = unrecorded;
    end
    if (t < 0) begin
      fail($sformatf("retirement of agent %0d matches no released transaction", retire_agent));
      return;
    end
    x = active[t];
    note_coverage(x);
    active[t] = null;
    finished++;
    send_late(x, t);
  endfunction

  // Answers that timed out come late, well apart, and each is dropped and
  // logged. Until the last has arrived the tracker must not be taken again.
  longint late_next;
  longint late_until[TRACKERS];
  longint late_last;

  function automatic longint late_due();
    late_next = ((late_next > cycle) ? late_next : cycle) + $urandom_range(3, 40);
    late_last = late_next;
    return late_next;
  endfunction

  function automatic void check_owed();
    for (int t = 0; t < TRACKERS; t++) begin
      if (free[t] && cycle <= late_until[t]) begin
        fail($sformatf("tracker %0d free while a late answer is owed until cycle %0d", t,
                       late_until[t]));

        late_until[t] = 0;
      end
    end
  endfunction

  function automatic void send_late(Txn x, int t);
    slice_srsp_t item;
    slice_wdat_t beat;
    if (x.error_flow) return;
    late_last = 0;
    if (x.ack_never) begin
      item = '0;
      item.srsp.kind = SrspCompAck;
      item.srsp.slice = slice_id_t'(SliceIndex);
      item.srsp.handle = '{snoop: 1'b0, tracker: tracker_id_t'(t)};
      item.core = x.agent[CoreW-1:0];
      srsp_queue.push_back('{due: late_due(), srsp: item});
      exp_tracker_protocol++;
      coverage[CovLateAck]++;
    end
    if (x.wdat_never) begin
      for (int b = 0; b < 2; b++) begin
        beat = '0;
        beat.wdat.data = ~ref_wdat_beat(x.line, b[0]);
        beat.wdat.beat = b[0];
        beat.wdat.slice = slice_id_t'(SliceIndex);
        beat.wdat.handle = '{snoop: 1'b0, tracker: tracker_id_t'(t)};
        beat.agent = x.agent;
        wdat_queue.push_back('{due: late_due(), wdat: beat});
        exp_tracker_protocol++;
      end
      coverage[CovLateWdat]++;
    end
    if (x.exp_snoop) begin
      for (int c = 0; c < NumCores; c++) begin
        if (!x.exp_snoop_request.cores[c]) continue;
        if (x.answer_never[c]) begin
          item = '0;
          item.srsp.kind = SrspSnoop;
          item.srsp.slice = slice_id_t'(SliceIndex);
          item.srsp.handle = '{snoop: 1'b1, tracker: tracker_id_t'(t)};
          item.core = core_id_t'(c);
          srsp_queue.push_back('{due: late_due(), srsp: item});
          exp_snoop_protocol++;
          coverage[CovLateAnswer]++;
        end else if (x.data_lost[c]) begin
          for (int b = 0; b < 2; b++) begin
            beat = '0;
            beat.wdat.data = ~ref_snoop_beat(x.exp_snoop_request.line_addr, core_id_t'(c), b[0]);
            beat.wdat.beat = b[0];
            beat.wdat.slice = slice_id_t'(SliceIndex);
            beat.wdat.handle = '{snoop: 1'b1, tracker: tracker_id_t'(t)};
            beat.agent = agent_id_t'(c);
            wdat_queue.push_back('{due: late_due(), wdat: beat});
            exp_snoop_protocol++;
          end
          coverage[CovLateAnswer]++;
        end
      end
    end
    if (late_last > 0) late_until[t] = late_last;

  endfunction

  function automatic void check_pass();
    Txn x;
    x = owner_of(int'(pass.tracker), "pass request");
    if (x == null) return;
    if (pass.kind == PassComplete) begin
      if (!x.exp_complete || x.seen_complete) begin
        fail($sformatf("txn %0d unexpected completion pass", x.id));
        return;
      end
      x.seen_complete = 1;
      if (pass.update !== x.exp_update || pass.set != x.set || pass.way != x.way) begin
        fail($sformatf("txn %0d completion %p, expected %p", x.id, pass.update, x.exp_update));
      end
      if (x.exp_snoop && x.hit && !x.snoop_done_seen) fail($sformatf("txn %0d completes before its snoop", x.id));
      schedule_result('{valid: 1'b1, kind: PassComplete, tracker: pass.tracker, outcome: OutcomeDone,
                        default: '0}, cycle + 5);
      return;
    end
    if (pass.kind != PassLookup || pass.opcode != x.opcode || pass.line_addr != x.line
        || pass.agent != x.agent || pass.txn_id != x.txn_id || pass.cls != x.cls || pass.set != x.set) begin
      fail($sformatf("txn %0d retry pass %p", x.id, pass));
    end
    if (pass.illegal !== x.wrong_core) begin
      fail($sformatf("txn %0d retry pass marked %0d, core ID %0d on port %0d", x.id, pass.illegal,
                     x.core_id, x.agent));
    end
    schedule_result(lookup_for(x), cycle + 5);
  endfunction

  function automatic void check_snoop_request();
    Txn x;
    x = owner_of(int'(snoop_request.tracker), "snoop request");
    if (x == null) return;
    if (!x.exp_snoop || x.seen_snoop_request) begin
      fail($sformatf("txn %0d unexpected snoop request", x.id));
      return;
    end
    x.seen_snoop_request = 1;
    if (x.snoop_timeout) x.wait_start = cycle;
    if (snoop_request.kind != x.exp_snoop_request.kind || snoop_request.line_addr != x.exp_snoop_request.line_addr
        || snoop_request.cores != x.exp_snoop_request.cores || snoop_request.sink != x.exp_snoop_request.sink
        || snoop_request.opcode != x.opcode
        || (snoop_request.sink == SinkWriteback && snoop_request.wb_id != x.exp_snoop_request.wb_id)) begin
      fail($sformatf("txn %0d snoop request %p, expected %p", x.id, snoop_request, x.exp_snoop_request));
    end
  endfunction

  function automatic void check_snoop_done();
    Txn x;
    x = owner_of(int'(snoop_done.tracker), "snoop done");
    if (x == null) return;
    if (!x.seen_snoop_request || x.snoop_done_seen) fail($sformatf("txn %0d unexpected snoop done", x.id));
    x.snoop_done_seen = 1;
    x.wait_start = -1;
    if (snoop_done.dirty != x.dirty) fail($sformatf("txn %0d snoop dirty %0d", x.id, snoop_done.dirty));
    if (snoop_done.kept != x.kept) fail($sformatf("txn %0d snoop kept %h, expected %h", x.id, snoop_done.kept, x.kept));
    if (snoop_done.error != x.snoop_timeout) fail($sformatf("txn %0d snoop error %0d", x.id, snoop_done.error));
  endfunction

  function automatic void check_snp();
    Txn x;
    int c;
    int t;
    c = int'(snp.core);
    t = int'(snp.snp.handle.tracker);
    x = owner_of(t, "SNP");
    if (x == null) return;
    if (!snp.snp.handle.snoop || snp.snp.slice != slice_id_t'(SliceIndex)
        || snp.snp.kind != x.exp_snoop_request.kind || snp.snp.line_addr != x.exp_snoop_request.line_addr) begin
      fail($sformatf("txn %0d SNP %p", x.id, snp));
    end
    if (!x.exp_snoop_request.cores[c] || x.snp_seen[c]) begin
      fail($sformatf("txn %0d SNP to core %0d not expected", x.id, c));
      return;
    end
    x.snp_seen[c] = 1;
    schedule_answer(x, c, t);
  endfunction

  function automatic void check_mem_read();
    Txn x;
    int t;
    t = int'(mem_read.tracker);
    x = owner_of(t, "memory read");
    if (x == null) return;
    if (!x.exp_mem || x.seen_mem || mem_read.line_addr != x.line) begin
      fail($sformatf("txn %0d unexpected memory read %p", x.id, mem_read));
      return;
    end
    x.seen_mem = 1;
    for (int b = 0; b < 2; b++) begin
      linebuf_write_t beat;
      beat = '{tracker: tracker_id_t'(t), beat: b[0], data: ref_mem_beat(x.line, b[0]), error: 1'b0};
      beat_queue.push_back('{due: cycle + $urandom_range(10, 60) + b, beat: beat});
    end
  endfunction

  function automatic void check_data_read();
    Txn x;
    x = owner_of(int'(data_read.tracker), "array read");
    if (x == null) return;
    if (!x.exp_read || x.seen_read) begin
      fail($sformatf("txn %0d unexpected array read %p", x.id, data_read));
      return;
    end
    x.seen_read = 1;
    if (data_read.dest != x.exp_read_dest || data_read.set != x.set || data_read.way != x.way) begin
      fail($sformatf("txn %0d array read %p", x.id, data_read));
    end
    if (data_read.dest == DestWriteback && data_read.wb_id != x.victim_wb_id) begin
      fail($sformatf("txn %0d victim read to entry %0d", x.id, data_read.wb_id));
    end
    if (data_read.dest == DestWriteback && x.exp_snoop && !x.snoop_done_seen) begin
      fail($sformatf("txn %0d victim read before its snoop", x.id));
    end
    if (data_read.dest == DestResponse) begin
      if (data_read.header.agent != x.agent || data_read.header.txn_id != x.txn_id
          || data_read.header.state != x.action.grant
          || data_read.header.handle != own_handle(x)) begin
        fail($sformatf("txn %0d response header %p", x.id, data_read.header));
      end
      if (!x.snoop_done_seen) fail($sformatf("txn %0d data before its snoops", x.id));
      schedule_link(x, 0, data_read.header);
    end
  endfunction

  function automatic void check_data_write();
    Txn x;
    x = owner_of(int'(data_write.tracker), "data write");
    if (x == null) return;
    if (!x.exp_write || x.seen_write) begin
      fail($sformatf("txn %0d unexpected data write", x.id));
      return;
    end
    x.seen_write = 1;
    if (data_write.write != x.exp_write_array || data_write.respond != x.exp_write_respond
        || data_write.error != x.exp_write_error || data_write.set != x.set || data_write.way != x.way) begin
      fail($sformatf("txn %0d data write flags write=%0d respond=%0d error=%0d", x.id,
                     data_write.write, data_write.respond, data_write.error));
    end
    if (!x.exp_write_error && data_write.data !== x.exp_write_data) begin
      fail($sformatf("txn %0d data write carries the wrong line", x.id));
    end
    if (data_write.respond && (data_write.header.state != x.exp_write_state
        || data_write.header.agent != x.agent || data_write.header.txn_id != x.txn_id
        || data_write.header.handle != own_handle(x))) begin
      fail($sformatf("txn %0d write header %p", x.id, data_write.header));
    end
    if (x.exp_mem && !x.mem_done_sent) fail($sformatf("txn %0d fill before memory", x.id));
    if (x.exp_mem && x.exp_read && x.exp_read_dest == DestWriteback && !x.seen_read) begin
      fail($sformatf("txn %0d fill ahead of the victim read", x.id));
    end
    if (x.exp_snoop && x.hit && !x.snoop_done_seen) fail($sformatf("txn %0d write before its snoops", x.id));
    write_done_queue.push_back('{due: cycle + $urandom_range(2, 15), tracker: x.tracker});
    if (data_write.respond) schedule_link(x, 0, data_write.header);
  endfunction

  function automatic void check_rsp();
    Txn x;
    x = owner_of(int'(rsp.rsp.handle.tracker), "RSP");
    if (x == null) return;
    if (!x.exp_rsp || x.seen_rsp) begin
      fail($sformatf("txn %0d unexpected RSP %p", x.id, rsp));
      return;
    end
    x.seen_rsp = 1;
    if (rsp.agent != x.agent || rsp.rsp.kind != x.exp_rsp_kind || rsp.rsp.state != x.exp_rsp_state
        || rsp.rsp.err != x.exp_rsp_err || rsp.rsp.txn_id != x.txn_id
        || rsp.rsp.slice != slice_id_t'(SliceIndex) || rsp.rsp.handle.snoop) begin
      fail($sformatf("txn %0d RSP %p", x.id, rsp));
    end
    if (x.exp_snoop && x.hit && !x.snoop_done_seen) fail($sformatf("txn %0d Comp before its snoops", x.id));
    if (rsp.rsp.kind == RspDbidResp && x.wdat_never) x.wait_start = cycle;
    if (rsp.rsp.kind == RspDbidResp) schedule_wdat(x);
    if (rsp.rsp.kind == RspComp) schedule_ack(x, 0);
  endfunction

  function automatic void check_commit();
    Txn x;
    int found;
    found = -1;
    for (int t = 0; t < TRACKERS; t++) begin
      if (active[t] != null && active[t].exp_commit && !active[t].seen_commit
          && active[t].victim_wb_id == wb_commit_id) found = t;
    end
    if (found < 0) begin
      fail($sformatf("commit of writeback entry %0d not expected", wb_commit_id));
      return;
    end
    x = active[found];
    x.seen_commit = 1;
    if (wb_commit_drop != x.exp_commit_drop) fail($sformatf("txn %0d commit drop %0d", x.id, wb_commit_drop));
    if (x.exp_snoop && !x.snoop_done_seen) fail($sformatf("txn %0d commit before its snoop", x.id));
    if (x.exp_read && x.exp_read_dest == DestWriteback && !x.seen_read) fail($sformatf("txn %0d commit before its array read", x.id));
  endfunction

  // Victim data from a snoop goes to the writeback entry
  function automatic void check_wb_data();
    bit matched;
    matched = 0;
    for (int t = 0; t < TRACKERS; t++) begin
      Txn x;
      x = active[t];
      if (x == null || !x.exp_snoop || x.exp_snoop_request.sink != SinkWriteback
          || x.victim_wb_id != wb_data.wb_id) continue;
      for (int c = 0; c < NumCores; c++) begin
        if (x.exp_snoop_request.cores[c] && (x.answer_data[c] || x.silent_data[c])
            && wb_data.data == ref_snoop_beat(x.victim_line, core_id_t'(c), wb_data.beat)) begin
          matched = 1;
        end
      end
    end
    if (!matched) fail($sformatf("writeback data for entry %0d matches no victim", wb_data.wb_id));
  endfunction

  // A stray SRSP and a stray WDAT due in the same cycle, both for the
  // trackers or both for the snoop engine; each must be logged
  function automatic void send_stray_pair(int first, int second, bit for_snoop);
    slice_srsp_t item;
    slice_wdat_t beat;
    quarantine[first] = 1;
    quarantine[second] = 1;
    item = '0;
    item.srsp.kind = for_snoop ? SrspSnoop : SrspCompAck;
    item.srsp.slice = slice_id_t'(SliceIndex);
    item.srsp.handle = '{snoop: for_snoop, tracker: tracker_id_t'(first)};
    item.core = core_id_t'($urandom);
    beat = '0;
    beat.wdat.data = beat_t'({8{$urandom}});
    beat.wdat.beat = 1'($urandom);
    beat.wdat.slice = slice_id_t'(SliceIndex);
    beat.wdat.handle = '{snoop: for_snoop, tracker: tracker_id_t'(second)};
    beat.agent = agent_id_t'($urandom_range(0, NumCores - 1));
    srsp_queue.push_back('{due: cycle + 1, srsp: item});
    wdat_queue.push_back('{due: cycle + 1, wdat: beat});
    if (for_snoop) exp_snoop_protocol += 2;
    else exp_tracker_protocol += 2;
  endfunction

  function automatic bit any_quarantine();
    for (int t = 0; t < TRACKERS; t++) if (quarantine[t]) return 1;
    return 0;
  endfunction

  function automatic void count_error(error_event_t event_record, bit from_snoop);
    if (!event_record.valid) return;
    case (event_record.kind)
      EvTimeout: if (from_snoop) got_snoop_timeouts++; else got_tracker_timeouts++;
      EvProtocol: if (from_snoop) got_snoop_protocol++; else got_tracker_protocol++;
      default: fail($sformatf("unexpected error record %p", event_record));
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------

  int unsigned started;
  int unsigned abandoned;
  bit serial_phase;
  bit reset_done;
  bit force_alloc;
  int unsigned timeout_base[3];
  bit timeout_lowered;
  longint lowered_cycle;
  int lowered_ids[$];

  function automatic int take_due_result();
    for (int i = 0; i < result_queue.size(); i++) begin
      if (result_queue[i].due == cycle) return i;
      if (result_queue[i].due < cycle) fail("a lookup result missed its cycle");
    end
    return -1;
  endfunction

  task automatic drive();
    int index;
    int choice;
    Txn x;
    agent_vec_t rsp_open;
    core_vec_t snp_open;

    // Like the router, never grant one destination in two cycles in a row
    rsp_open = rsp_pending;
    if (rsp_grant.valid) rsp_open[rsp_grant.agent] = 1'b0;
    snp_open = snp_pending;
    if (snp_grant.valid) snp_open[snp_grant.agent[CoreW-1:0]] = 1'b0;

    alloc_valid = 0;
    alloc = '0;
    result = '0;
    wake = '0;
    srsp_valid = 0;
    srsp = '0;
    wdat_valid = 0;
    wdat = '0;
    mem_done_valid = 0;
    mem_done = '0;
    data_write_done_valid = 0;
    data_write_done_tracker = '0;
    data_queued_valid = 0;
    data_queued = '0;
    rsp_grant = '0;
    snp_grant = '0;
    linebuf_valid[1] = 0;
    linebuf[1] = '0;

    // The agents take every DBIDResp and Comp in E, and the last beat of every
    // line that asks for a CompAck, one cycle after it leaves, and every SNP
    // in the cycle it leaves. An SRSP takes longer than that through the
    // router, so a core's answer never reaches the snoop engine before the
    // report of its take.
    snp_taken = '0;
    rsp_taken = rsp_take_next;
    rdat_taken = rdat_take_next;
    rsp_take_next = '0;
    rdat_take_next = '0;

    // Lookup results, five cycles after their pass
    index = take_due_result();
    if (index >= 0) begin
      result = result_queue[index].result;
      result_queue.delete(index);
      x = active[result.tracker];
      if (x != null && result.kind != PassComplete) begin
        if (result.outcome inside {OutcomePark, OutcomeParkWay}) begin
          x.parks_left--;
          wake_queue.push_back('{due: cycle + $urandom_range(1, 30), tracker: x.tracker});
          if (result.outcome == OutcomeParkWay) coverage[CovPark]++;
        end else if (result.outcome == OutcomeReplay) begin
          x.parks_left--;
          coverage[CovReplay]++;
        end else begin
          x.lookup_done = 1;
          if (!x.error_flow && x.hit && x.action.read_array) schedule_link(x, 3, response_header(x));
        end
      end else if (x != null) begin
        x.complete_result_sent = 1;
      end
    end

    // New transactions
    if (started < SERIAL + PARALLEL && (force_alloc || chance(serial_phase ? 30 : 60))) begin
      bit idle;
      idle = 1;
      for (int t = 0; t < TRACKERS; t++) if (active[t] != null) idle = 0;
      if (!serial_phase || idle) begin
        choice = $urandom_range(0, TRACKERS - 1);
        for (int k = 0; k < TRACKERS; k++) begin
          int t;
          t = (choice + k) % TRACKERS;
          if (free[t] && active[t] == null && !quarantine[t]) begin
            x = draw(t);
            active[t] = x;
            alloc_valid = 1;
            alloc.tracker = tracker_id_t'(t);
            alloc.request.agent = x.agent;
            alloc.request.req.opcode = x.opcode;
            alloc.request.req.addr = {x.line, 6'h0};
            alloc.request.req.core_id = x.core_id;
            alloc.request.req.cls = x.cls;
            alloc.request.req.txn_id = x.txn_id;
            schedule_result(lookup_for(x), cycle + 5);
            started++;
            force_alloc = 0;
            if (serial_phase && started >= SERIAL) serial_phase = 0;
            break;
          end
        end
      end
    end

    // Stray messages for idle trackers, sometimes two in one cycle
    if (!serial_phase && chance(1) && !any_quarantine() && started < SERIAL + PARALLEL
        && !alloc_valid) begin
      int idle_trackers[$];
      for (int t = 0; t < TRACKERS; t++) begin
        if (free[t] && active[t] == null && !quarantine[t]) idle_trackers.push_back(t);
      end
      if (idle_trackers.size() >= 2 && chance(40)) begin
        send_stray_pair(idle_trackers[0], idle_trackers[1], chance(50));
      end else if (idle_trackers.size() >= 1) begin
        int t;
        t = idle_trackers[0];
        quarantine[t] = 1;
        if (chance(50)) begin
          slice_wdat_t beat;
          beat = '0;
          beat.wdat.handle = '{snoop: 1'b0, tracker: tracker_id_t'(t)};
          beat.wdat.slice = slice_id_t'(SliceIndex);
          beat.agent = agent_id_t'($urandom_range(0, NumCores - 1));
          wdat_queue.push_back('{due: cycle + 1, wdat: beat});
          exp_tracker_protocol++;
          coverage[CovStrayWdat]++;
        end else begin
          slice_srsp_t item;
          item = '0;
          item.srsp.kind = SrspSnoop;
          item.srsp.handle = '{snoop: 1'b1, tracker: tracker_id_t'(t)};
          item.core = core_id_t'($urandom);
          srsp_queue.push_back('{due: cycle + 1, srsp: item});
          exp_snoop_protocol++;
          coverage[CovStraySrsp]++;
        end
      end
    end

    pass_ready = !alloc_valid && chance(80);
    mem_read_ready = chance(70);
    data_read_ready = chance(70);
    data_write_ready = chance(65);

    // Wakes
    for (int i = 0; i < wake_queue.size(); i++) begin
      if (wake_queue[i].due <= cycle && !wake[wake_queue[i].tracker]) begin
        wake[wake_queue[i].tracker] = 1'b1;
        wake_queue.delete(i);
        i--;
      end
    end

    // One answer or CompAck and one write beat a cycle
    for (int i = 0; i < srsp_queue.size(); i++) begin
      if (srsp_queue[i].due <= cycle) begin
        srsp_valid = 1;
        srsp = srsp_queue[i].srsp;
        srsp_queue.delete(i);
        break;
      end
    end
    for (int i = 0; i < wdat_queue.size(); i++) begin
      if (wdat_queue[i].due <= cycle) begin
        wdat_valid = 1;
        wdat = wdat_queue[i].wdat;
        wdat_queue.delete(i);
        break;
      end
    end

    // Memory read data, held until taken
    if (beat_presented < 0) begin
      for (int i = 0; i < beat_queue.size(); i++) begin
        if (beat_queue[i].due <= cycle) begin
          // Beats of one burst stay in order
          bit earlier;
          earlier = 0;
          for (int j = 0; j < i; j++) begin
            if (beat_queue[j].beat.tracker == beat_queue[i].beat.tracker) earlier = 1;
          end
          if (!earlier) begin
            beat_presented = i;
            break;
          end
        end
      end
    end
    linebuf_valid[2] = beat_presented >= 0;
    linebuf[2] = (beat_presented >= 0) ? beat_queue[beat_presented].beat : '0;

    for (int i = 0; i < mem_done_queue.size(); i++) begin
      if (mem_done_queue[i].due <= cycle) begin
        mem_done_valid = 1;
        mem_done = mem_done_queue[i].done;
        mem_done_queue.delete(i);
        break;
      end
    end
    for (int i = 0; i < write_done_queue.size(); i++) begin
      if (write_done_queue[i].due <= cycle) begin
        data_write_done_valid = 1;
        data_write_done_tracker = tracker_id_t'(write_done_queue[i].tracker);
        write_done_queue.delete(i);
        break;
      end
    end

    // A link of a transaction that has already retired still reaches the
    // tracker, which must not take it for the data of its next transaction
    for (int i = 0; i < link_queue.size(); i++) begin
      if (link_queue[i].due <= cycle) begin
        data_queued_valid = 1;
        data_queued = link_queue[i].header;
        if (active[link_queue[i].header.handle.tracker] == link_queue[i].txn) begin
          rdat_header_t header;
          header = link_queue[i].header;
          if (header.state != PrivI || (!header.stash && link_queue[i].txn.exp_ack)) begin
            rdat_take_next[header.agent] = '{valid: 1'b1, stash: header.stash,
                                             txn_id: header.txn_id, tracker: header.handle.tracker};
          end
          schedule_ack(link_queue[i].txn, 0);
        end
        link_queue.delete(i);
        break;
      end
    end

    // Router grants, from what is pending now
    if (rsp_open != '0 && chance(70)) begin
      do choice = $urandom_range(0, NumAgents - 1); while (!rsp_open[choice]);
      rsp_grant = '{valid: 1'b1, agent: agent_id_t'(choice)};
    end
    if (snp_open != '0 && chance(70)) begin
      do choice = $urandom_range(0, NumCores - 1); while (!snp_open[choice]);
      snp_grant = '{valid: 1'b1, agent: agent_id_t'(choice)};
    end
  endtask

  task automatic observe();
    if (srsp_valid && srsp.srsp.kind == SrspCompAck && active[srsp.srsp.handle.tracker] != null) begin
      active[srsp.srsp.handle.tracker].ack_sent = 1;
    end
    if (srsp_valid && wdat_valid && quarantine[srsp.srsp.handle.tracker]
        && quarantine[wdat.wdat.handle.tracker] && srsp.srsp.handle.tracker != wdat.wdat.handle.tracker) begin
      if (wdat.wdat.handle.snoop && srsp.srsp.kind == SrspSnoop) coverage[CovSnoopStrayPair]++;
      if (!wdat.wdat.handle.snoop && srsp.srsp.kind != SrspSnoop) coverage[CovStrayPair]++;
    end
    if (srsp_valid && quarantine[srsp.srsp.handle.tracker]) quarantine[srsp.srsp.handle.tracker] = 0;
    if (wdat_valid && quarantine[wdat.wdat.handle.tracker]) begin
      quarantine[wdat.wdat.handle.tracker] = 0;
    end
    if (pass_valid && pass_ready) check_pass();
    if (snoop_request_valid && snoop_request_ready) check_snoop_request();
    if (snoop_done_valid) check_snoop_done();
    if (snp_valid) begin
      check_snp();
      snp_taken[snp.core] = '{valid: 1'b1, tracker: snp.snp.handle.tracker};
    end
    if (mem_read_valid && mem_read_ready) check_mem_read();
    if (data_read_valid && data_read_ready) check_data_read();
    if (data_write_valid && data_write_ready) check_data_write();
    if (rsp_valid) begin
      check_rsp();
      if (rsp.rsp.kind == RspDbidResp || rsp.rsp.state == PrivE) begin
        rsp_take_next[rsp.agent] = '{valid: 1'b1, tracker: rsp.rsp.handle.tracker};
      end
    end
    if (wb_commit_valid) check_commit();
    if (mem_done_valid) active[mem_done.tracker].mem_done_sent = 1;
    if (data_write_done_valid) active[data_write_done_tracker].write_done_sent = 1;
    if (linebuf_valid[2] && linebuf_ready[2]) begin
      linebuf_write_t beat;
      beat = beat_queue[beat_presented].beat;
      beat_queue.delete(beat_presented);
      beat_presented = -1;
      if (beat.beat) begin
        Txn x;
        x = active[beat.tracker];
        mem_done_queue.push_back('{due: cycle + $urandom_range(1, 3),
                                   done: '{tracker: beat.tracker, error: x.mem_error}});
      end
    end
    if (wb_data_valid) check_wb_data();
    count_error(tracker_error, 0);
    count_error(snoop_error, 1);
    // A stray that met two others is flagged lost instead of logged
    got_tracker_protocol += tracker_error.dropped;
    got_snoop_protocol += snoop_error.dropped;
    if (release_valid) check_release();
    if (retire_valid) check_retire();
    check_owed();
  endtask

  // Timeout records name the transaction's line and opcode, and the agent
  // that did not answer
  function automatic int lowest_silent(Txn x);
    for (int c = 0; c < NumCores; c++) begin
      if (x.exp_snoop_request.cores[c] && (x.answer_never[c] || x.data_lost[c])) return c;
    end
    return -1;
  endfunction

  // A protocol record names the illegal request's agent, opcode and line; a
  // stray message's record has only the agent
  always @(negedge clk) begin
    if (rst_n && tracker_error.valid && tracker_error.kind == EvProtocol) begin
      Txn match;
      match = null;
      for (int t = 0; t < TRACKERS; t++) begin
        if (active[t] != null && active[t].exp_record && !active[t].record_seen
            && active[t].line == tracker_error.line_addr && active[t].agent == tracker_error.agent
            && active[t].opcode == tracker_error.opcode) begin
          match = active[t];
        end
      end
      if (match != null) begin
        match.record_seen = 1;
      end else if (tracker_error.line_addr != '0 || tracker_error.opcode != opcode_e'(0)) begin
        fail($sformatf("protocol record %p names no illegal request", tracker_error));
      end
    end
    if (rst_n && snoop_error.valid && snoop_error.kind == EvProtocol
        && (snoop_error.line_addr != '0 || snoop_error.opcode != opcode_e'(0))) begin
      fail($sformatf("snoop protocol record %p carries a line or opcode", snoop_error));
    end
  end

  always @(negedge clk) begin
    if (rst_n && tracker_error.valid && tracker_error.kind == EvTimeout) begin
      bit found;
      found = 0;
      for (int t = 0; t < TRACKERS; t++) begin
        if (active[t] != null && active[t].line == tracker_error.line_addr
            && (active[t].ack_never || active[t].wdat_never)
            && active[t].agent == tracker_error.agent && active[t].opcode == tracker_error.opcode) begin
          found = 1;
        end
      end
      if (!found) fail($sformatf("timeout record %p names no waiting transaction", tracker_error));
    end
    if (rst_n && snoop_error.valid && snoop_error.kind == EvTimeout) begin
      bit found;
      found = 0;
      for (int t = 0; t < TRACKERS; t++) begin
        if (active[t] != null && active[t].snoop_timeout
            && active[t].exp_snoop_request.line_addr == snoop_error.line_addr
            && active[t].opcode == snoop_error.opcode
            && lowest_silent(active[t]) == int'(snoop_error.agent)) begin
          found = 1;
        end
      end
      if (!found) fail($sformatf("snoop timeout record %p names no silent core", snoop_error));
    end
  end

  // One transaction at a time first, then every tracker busy, with a reset
  // halfway through the second phase
  initial begin
    cfg = '0;
    cfg.timeout = 16'(Timeout);
    rst_n = 0;
    cycle = 0;
    errors = 0;
    finished = 0;
    started = 0;
    abandoned = 0;
    reset_done = 0;
    force_alloc = 0;
    timeout_base = '{default: 0};
    timeout_lowered = 0;
    lowered_cycle = 0;
    next_id = 0;
    serial_phase = 1;
    beat_presented = -1;
    pass_ready = 0;
    mem_read_ready = 0;
    data_read_ready = 0;
    data_write_ready = 0;
    linebuf_valid[2:1] = '0;
    linebuf[2:1] = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      active[t] = null;
      quarantine[t] = 0;
    end
    exp_tracker_timeouts = 0;
    exp_tracker_protocol = 0;
    exp_snoop_timeouts = 0;
    exp_snoop_protocol = 0;
    got_tracker_timeouts = 0;
    got_tracker_protocol = 0;
    got_snoop_timeouts = 0;
    got_snoop_protocol = 0;
    drive_idle();
    repeat (5) @(negedge clk);
    rst_n = 1;

    while (finished + abandoned < SERIAL + PARALLEL) begin
      if (!reset_done && started >= SERIAL + PARALLEL / 2) reset_in_traffic();
      lower_timeout();
      @(negedge clk);
      cycle++;
      drive();
      #1;
      observe();
      if (cycle > MaxCycles) begin
        fail($sformatf("watchdog: %0d of %0d transactions finished", finished + abandoned,
                       SERIAL + PARALLEL));
        break;
      end
    end

    // Late answers first, so that no tracker is still owed one
    for (int k = 0; k < 20000 && (srsp_queue.size() > 0 || wdat_queue.size() > 0); k++) begin
      @(negedge clk);
      cycle++;
      drive();
      #1;
      observe();
    end

    // Stray pairs with every tracker idle, so that each pair meets in one cycle
    for (int k = 0; k < 4 && TRACKERS >= 2; k++) begin
      repeat (8) begin
        @(negedge clk);
        cycle++;
        drive();
        #1;
        observe();
      end
      if (!any_quarantine() && active[0] == null && active[1] == null && free[0] && free[1]) begin
        send_stray_pair(0, 1, k[0]);
      end
    end

    // Drain the late and stray messages
    for (int k = 0; k < 20000 && (srsp_queue.size() > 0 || wdat_queue.size() > 0); k++) begin
      @(negedge clk);
      cycle++;
      drive();
      #1;
      observe();
    end
    repeat (50) begin
      @(negedge clk);
      cycle++;
      drive();
      #1;
      observe();
    end

    for (int i = 0; i < CovCount; i++) begin
      cover_e item;
      item = cover_e'(i);
      $display("  %s %0d", item.name(), coverage[i]);
      if (coverage[i] == 0) fail($sformatf("case %s never ran", item.name()));
    end
    exp_tracker_timeouts = coverage[CovAckTimeout] + coverage[CovWdatTimeout] - timeout_base[0]
        - timeout_base[1];
    exp_snoop_timeouts = coverage[CovSnoopTimeout] - timeout_base[2];
    if (got_tracker_timeouts != exp_tracker_timeouts) fail($sformatf("tracker timeouts %0d, expected %0d", got_tracker_timeouts, exp_tracker_timeouts));
    if (got_snoop_timeouts != exp_snoop_timeouts) fail($sformatf("snoop timeouts %0d, expected %0d", got_snoop_timeouts, exp_snoop_timeouts));
    if (got_tracker_protocol != exp_tracker_protocol) fail($sformatf("tracker protocol errors %0d, expected %0d", got_tracker_protocol, exp_tracker_protocol));
    if (got_snoop_protocol != exp_snoop_protocol) fail($sformatf("snoop protocol errors %0d, expected %0d", got_snoop_protocol, exp_snoop_protocol));

    if (errors == 0) begin
      $display("PASS tb_tracker: %0d transactions, %0d lost to a reset, in %0d cycles, TRACKERS=%0d",
               finished, abandoned, cycle, TRACKERS);
    end else begin
      $error("FAIL tb_tracker: %0d errors", errors);
    end
    $finish;
  end

  // A lower timeout written while agents are silent must end waits that have
  // already run past it. A wait ending at the old value would hang for a wrap
  // of the timer, so each such transaction must be gone well before that.
  task automatic lower_timeout();
    if (!timeout_lowered && !serial_phase && started >= SERIAL + PARALLEL / 4) begin
      for (int t = 0; t < TRACKERS; t++) begin
        if (active[t] != null && active[t].wait_start >= 0
            && cycle - active[t].wait_start >= LowTimeout + 20) begin
          lowered_ids.push_back(active[t].id);
        end
      end
      if (lowered_ids.size() > 0) begin
        timeout_lowered = 1;
        lowered_cycle = cycle;
        cfg.timeout = 16'(LowTimeout);
        coverage[CovTimeoutLowered]++;
      end
    end
    if (timeout_lowered && cycle == lowered_cycle + 800) begin
      for (int t = 0; t < TRACKERS; t++) begin
        if (active[t] != null && active[t].id inside {lowered_ids}) begin
          fail($sformatf("txn %0d still waits %0d cycles after the timeout was lowered",
                         active[t].id, cycle - lowered_cycle));
        end
      end
    end
  endtask

  // Reset with every tracker busy: all in flight is lost, every valid output
  // drops, every tracker comes back free, and a request is taken in the
  // first cycle after the reset
  task automatic reset_in_traffic();
    reset_done = 1;
    @(negedge clk);
    cycle++;
    rst_n = 0;
    drive_idle();
    repeat (3) begin
      #1;
      if (pass_valid || release_valid || retire_valid || snoop_request_valid || snoop_done_valid
          || data_write_valid || data_read_valid || mem_read_valid || rsp_valid || snp_valid
          || wb_commit_valid || tracker_error.valid || snoop_error.valid
          || linebuf_ready[0] !== 1'b1 || rsp_pending != '0 || snp_pending != '0) begin
        fail("an output is active in reset");
      end
      @(negedge clk);
      cycle++;
    end
    for (int t = 0; t < TRACKERS; t++) begin
      if (active[t] != null) abandoned++;
      active[t] = null;
      quarantine[t] = 0;
      late_until[t] = 0;
    end
    result_queue.delete();
    srsp_queue.delete();
    wdat_queue.delete();
    beat_queue.delete();
    write_done_queue.delete();
    link_queue.delete();
    wake_queue.delete();
    mem_done_queue.delete();
    beat_presented = -1;
    got_tracker_timeouts = 0;
    got_snoop_timeouts = 0;
    got_tracker_protocol = 0;
    got_snoop_protocol = 0;
    exp_tracker_protocol = 0;
    exp_snoop_protocol = 0;
    timeout_base[0] = coverage[CovAckTimeout];
    timeout_base[1] = coverage[CovWdatTimeout];
    timeout_base[2] = coverage[CovSnoopTimeout];
    rst_n = 1;
    force_alloc = 1;
    drive();
    #1;
    if (free !== '1) fail("trackers not free after reset");
    if (!alloc_valid) fail("no request in the first cycle after reset");
    observe();
  endtask

  task automatic drive_idle();
    alloc_valid = 0;
    alloc = '0;
    result = '0;
    wake = '0;
    srsp_valid = 0;
    srsp = '0;
    wdat_valid = 0;
    wdat = '0;
    mem_done_valid = 0;
    mem_done = '0;
    data_write_done_valid = 0;
    data_write_done_tracker = '0;
    data_queued_valid = 0;
    data_queued = '0;
    rsp_grant = '0;
    snp_grant = '0;
    snp_taken = '0;
    rsp_taken = '0;
    rdat_taken = '0;
    rsp_take_next = '0;
    rdat_take_next = '0;
  endtask

endmodule
