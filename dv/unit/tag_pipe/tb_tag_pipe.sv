// Testbench of the tag pipe and victim selector against a reference model
//
// The testbench stands in for the arbiter, the lock table and the writeback
// buffer. It issues passes that keep the bank and set rules, answers each
// lock lookup at random, and checks every pass at T5 against its own model of
// the tag array, the directory rules, DRRIP, the secure tiers and the LFSR:
// the result, the row written and its timing, the hit data read, the
// writeback entry and the events. All checking runs at the falling edge.

module tb_tag_pipe
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 4,
    parameter int unsigned SETS = 256,
    parameter int unsigned SLICE_INDEX = 1,
    parameter int unsigned PASSES = 6000
) ();

  localparam int unsigned SliceBits = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 0;
  localparam int unsigned SetBits = $clog2(SETS);
  localparam int unsigned TagW = LineAddrW - SliceBits - SetBits;
  localparam int unsigned BankRows = SETS / 4;
  localparam int unsigned EntryW = TagW + 29;
  localparam int unsigned CheckW = (EntryW <= 57) ? 7 : 8;
  localparam int unsigned CodeW = EntryW + CheckW;
  localparam int unsigned Trackers = 48;
  localparam int unsigned PoolSets = 12;
  localparam int unsigned PoolTags = 22;

  // Stored format of one way, low bits last
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [1:0]      state;
    logic [15:0]     cv;
    logic            ov;
    logic [3:0]      owner;
    logic [3:0]      cls;
    logic [1:0]      rrpv;
  } mentry_t;

  // ---------------------------------------------------------------------
  // Clock, reset, watchdog
  // ---------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 40 * PASSES + 20000) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  task automatic fail(string message);
    errors++;
    if (errors <= 30) begin
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  // ---------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------

  slice_cfg_t     cfg;
  slice_inject_t  inject;
  logic           init_done;
  logic           init_done_next;
  logic           pass_valid;
  pass_t          pass;
  logic           query_valid;
  lock_query_t    query;
  lock_answer_t   answer;
  logic           data_read_valid;
  data_read_t     data_read;
  lookup_result_t lock_result;
  logic           replay;
  lookup_result_t result;
  logic           wb_free;
  wb_id_t         wb_id;
  logic           wb_alloc_valid;
  wb_alloc_t      wb_alloc;
  victim_event_t  victim_event;
  error_event_t   error_event;
  logic           replay_coin;

  assign replay = replay_coin && lock_result.valid
      && (lock_result.outcome == OutcomePark || lock_result.outcome == OutcomeParkWay);

  smn_tag_pipe #(
      .NUM_SLICES (NUM_SLICES),
      .SETS       (SETS),
      .TRACKERS   (Trackers),
      .SLICE_INDEX(SLICE_INDEX)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .inject_i         (inject),
      .init_done_o      (init_done),
      .init_done_next_o (init_done_next),
      .pass_valid_i     (pass_valid),
      .pass_i           (pass),
      .query_valid_o    (query_valid),
      .query_o          (query),
      .answer_i         (answer),
      .data_read_valid_o(data_read_valid),
      .data_read_o      (data_read),
      .lock_result_o    (lock_result),
      .replay_i         (replay),
      .result_o         (result),
      .wb_free_i        (wb_free),
      .wb_alloc_id_i    (wb_id),
      .wb_alloc_valid_o (wb_alloc_valid),
      .wb_alloc_o       (wb_alloc),
      .victim_event_o   (victim_event),
      .error_event_o    (error_event)
  );

  // Bank ports and the row being written, decoded here
  logic [3:0] bank_request;
  logic [3:0] bank_write;
  logic [3:0][SetBits-3:0] bank_address;
  logic [3:0][16*CodeW-1:0] bank_wdata;

  for (genvar b = 0; b < 4; b++) begin : g_bank_peek
    assign bank_request[b] = u_dut.u_banks.g_bank[b].request;
    assign bank_write[b]   = u_dut.u_banks.g_bank[b].write_enable;
    assign bank_address[b] = u_dut.u_banks.g_bank[b].address;
    assign bank_wdata[b]   = u_dut.u_banks.g_bank[b].wdata;
  end

  logic [15:0][CodeW-1:0] written_code;
  logic [15:0][EntryW-1:0] written_data;
  logic [15:0] written_corrected;
  logic [15:0] written_uncorrectable;

  assign written_code = u_dut.write_row;

  for (genvar w = 0; w < 16; w++) begin : g_written
    smn_secded_dec #(
        .DATA_W(EntryW)
    ) u_dec (
        .code_i         (written_code[w]),
        .data_o         (written_data[w]),
        .corrected_o    (written_corrected[w]),
        .uncorrectable_o(written_uncorrectable[w])
    );
  end

  // ---------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------

  mentry_t                  model_row               [SETS] [16];
  bit                       model_uncorr            [SETS] [16];
  bit                       model_single            [SETS] [16];
  logic         [CodeW-1:0] model_raw               [SETS] [16];
  bit                       model_raw_known         [SETS] [16];
  logic         [     15:0] model_lfsr;
  int unsigned              model_psel;
  int unsigned              model_count;
  inject_kind_e             model_inject;
  logic         [CodeW-1:0] model_inject_flip;

  // Coverage of the cases the test must reach
  int unsigned              cover_tier_fill         [   4];
  int unsigned              cover_tier_park         [   4];
  int unsigned              cover_outcome           [   8];
  int unsigned              cover_srrip_leader_fill;
  int unsigned              cover_brrip_leader_fill;
  int unsigned              cover_follower_brrip;
  int unsigned              cover_follower_srrip;
  int unsigned              cover_brrip_at_2;
  int unsigned              cover_aging;
  int unsigned              cover_wb_replay;
  int unsigned              cover_wb_taken;
  int unsigned              cover_lock_replay;
  int unsigned              cover_injected_single;
  int unsigned              cover_injected_double;
  int unsigned              cover_injected_data_bit;
  int unsigned              cover_injected_check_bit;
  int unsigned              cover_corrected_event;
  int unsigned              cover_uncorr_event;
  int unsigned              cover_err_tag;
  int unsigned              cover_hit_beside_error;
  int unsigned              cover_clean_keeps_rrpv;
  int unsigned              cover_data_read;
  int unsigned              cover_cross_core;
  int unsigned              cover_shield_broken;
  int unsigned              cover_masked_fill;
  int unsigned              cover_flush_hit;
  int unsigned              cover_scrub_hit;
  int unsigned              cover_scrub_invalid;
  int unsigned              cover_scrub_locked;
  int unsigned              cover_seed_in_traffic;
  int unsigned              cover_mixed_errors;
  int unsigned              cover_init_clears;

  function automatic logic [15:0] lfsr_next(logic [15:0] q);
    return {q[14:0], q[15] ^ q[13] ^ q[12] ^ q[10]};
  endfunction

  function automatic bit is_srrip_leader(int unsigned set);
    return (set % 64) == ((set / 64) % 32);
  endfunction

  function automatic bit is_brrip_leader(int unsigned set);
    return (set % 64) == 32 + (31 - (set / 64) % 32);
  endfunction

  // Slice hash of a line address: XOR of its ten nibbles, folded
  function automatic int unsigned slice_hash(logic [39:0] line);
    logic [3:0] h;
    h = '0;
    for (int i = 0; i < 10; i++) h ^= line[i*4+:4];
    case (SliceBits)
      0: return 0;
      1: return ^h;
      2: return h[3:2] ^ h[1:0];
      default: return h;
    endcase
  endfunction

  function automatic logic [39:0] make_line(logic [TagW-1:0] tag, int unsigned set);
    logic [39:0] line;
    line = '0;
    line[39-:TagW] = tag;
    line[SliceBits+:SetBits] = SetBits'(set);
    line |= 40'((slice_hash(line) ^ SLICE_INDEX) & ((1 << SliceBits) - 1));
    if (slice_hash(line) != SLICE_INDEX) $fatal(1, "make_line: slice hash");
    return line;
  endfunction

  function automatic logic [TagW-1:0] tag_of(logic [39:0] line);
    return line[39-:TagW];
  endfunction

  function automatic dir_entry_t as_dir(mentry_t e);
    dir_entry_t d;
    d.tag = tag_t'(e.tag);
    d.state = llc_state_e'(e.state);
    d.core_valid = e.cv;
    d.owner_valid = e.ov;
    d.owner = e.owner;
    d.cls = e.cls;
    d.rrpv = e.rrpv;
    return d;
  endfunction

  task automatic model_reset();
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < 16; w++) begin
        model_row[s][w] = '0;
        model_uncorr[s][w] = 0;
        model_single[s][w] = 0;
        model_raw_known[s][w] = 0;
      end
    end
    model_lfsr   = 16'hACE1;
    model_psel   = 512;
    model_count  = 0;
    model_inject = InjectNone;
  endtask

  // ---------------------------------------------------------------------
  // Directory rules for the opcodes the test sends
  // ---------------------------------------------------------------------

  typedef struct {
    bit          error;
    resp_err_e   err;
    bit          allocate;
    bit          write_way;
    bit          read_array;
    priv_state_e grant;
    mentry_t     entry;
  } decision_t;

  function automatic decision_t decide(opcode_e op, int unsigned agent, int unsigned cls, bit hit,
                                       mentry_t e, bit set_error);
    decision_t        d;
    bit               is_core;
    logic      [15:0] me;
    logic      [15:0] others;
    bit               holds;
    bit               owns;
    bit               other_owns;
    bit               unique_read;
    mentry_t          fill;

    d = '{default: 0};
    d.err = ErrNone;
    d.grant = PrivI;
    d.entry = e;
    is_core = agent < 16;
    me = is_core ? 16'(1) << agent : '0;
    others = e.cv & ~me;
    holds = hit && (e.cv & me) != 0;
    owns = hit && is_core && e.ov && e.owner == agent[3:0];
    other_owns = hit && e.ov && !owns;
    fill = '0;
    fill.state = 2'(LlcClean);
    fill.cls = 4'(cls);

    if (!is_core && op inside {OpReadShared, OpReadUnique, OpCleanUnique,
                                        OpEvictClean, OpWriteBackDirty}) begin
      d.error = 1;
      d.err   = ErrProtocol;
    end else if (!hit && set_error) begin
      d.error = 1;
      d.err   = ErrTag;
    end else begin
      case (op)
        OpReadShared: begin
          d.grant = PrivS;
          d.write_way = 1;
          if (!hit) begin
            d.allocate = 1;
            d.entry = fill;
            d.entry.cv = me;
          end else begin
            d.entry.cv   = e.cv | me;
            d.entry.ov   = 0;
            d.entry.cls  = 4'(cls);
            d.read_array = !other_owns;
          end
        end
        OpReadUnique, OpCleanUnique: begin
          unique_read = (op == OpReadUnique) || !holds;
          d.grant = PrivE;
          d.write_way = 1;
          if (!hit) begin
            d.allocate = 1;
            d.entry = fill;
          end else begin
            d.entry.cls  = 4'(cls);
            d.read_array = unique_read && others == 0;
          end
          d.entry.cv = me;
          d.entry.ov = 1;
          d.entry.owner = 4'(agent);
        end
        OpReadOnce: begin
          d.grant = PrivI;
          d.write_way = 1;
          if (!hit) begin
            d.allocate = 1;
            d.entry = fill;
          end else if (other_owns) begin
            d.entry.ov = 0;
          end else begin
            d.read_array = 1;
          end
        end
        OpEvictClean: begin
          if (holds) begin
            d.write_way = 1;
            d.entry.cv  = others;
            d.entry.ov  = e.ov && !owns;
          end
        end
        OpWriteBackDirty: begin
          if (owns) begin
            d.write_way = 1;
            d.entry.state = 2'(LlcDirty);
            d.entry.cv = others;
            d.entry.ov = 0;
          end
        end
        // The tracker writes a clean's final state, only the owner goes at once
        OpCleanShared: begin
          if (hit && e.ov) begin
            d.write_way = 1;
            d.entry.ov  = 0;
          end
        end
        default: ;
      endcase
    end
    return d;
  endfunction

  // ---------------------------------------------------------------------
  // Victim choice
  // ---------------------------------------------------------------------

  typedef struct {
    bit          any;
    bit          found;
    int unsigned way;
    int unsigned tier;    // 0 invalid, 1 DRRIP or unheld, 2 own, 3 random
    int unsigned age;
    bit          brrip;
    int unsigned insert;
  } choice_t;

  function automatic choice_t choose(int unsigned set, int unsigned agent, int unsigned cls,
                                     opcode_e op, logic [15:0] locked, slice_cfg_t cfg);
    choice_t            c;
    logic        [15:0] allowed;
    logic        [15:0] usable;
    logic        [15:0] free;
    logic        [15:0] held;
    logic        [15:0] shielded;
    logic        [15:0] tier     [ 4];
    logic        [15:0] members;
    int unsigned        count    [16];
    int unsigned        best;
    int unsigned        max_all;
    int unsigned        max_free;
    logic        [15:0] me;
    int unsigned        start;

    c = '{default: 0};
    me = (agent < 16) ? 16'(1) << agent : '0;
    allowed = (cfg.masks_on || op == OpWriteStash) ? cfg.way_mask[cls] : 16'hFFFF;
    for (int w = 0; w < 16; w++) begin
      usable[w] = !model_uncorr[set][w] && model_row[set][w].state != 0;
      free[w]   = !model_uncorr[set][w] && model_row[set][w].state == 0;
      held[w]   = usable[w] && model_row[set][w].cv != 0;
    end
    for (int k = 0; k < 16; k++) count[k] = 0;
    for (int w = 0; w < 16; w++) if (held[w]) count[model_row[set][w].cls]++;
    for (int w = 0; w < 16; w++) begin
      shielded[w] = held[w] && count[model_row[set][w].cls] <= cfg.quota[model_row[set][w].cls];
      if (held[w] && !shielded[w] && allowed[w]) cover_shield_broken++;
    end

    tier[0] = allowed & free;
    if (cfg.mode == ModeSecure) begin
      tier[1] = allowed & usable & ~shielded;
      tier[2] = '0;
      for (int w = 0; w < 16; w++) begin
        tier[2][w] = allowed[w] && usable[w] && shielded[w] && agent < 16
            && model_row[set][w].cv == me;
      end
      tier[3] = allowed & usable & ~tier[1] & ~tier[2];
    end else begin
      tier[1] = allowed & usable;
      tier[2] = '0;
      tier[3] = '0;
    end

    for (int k = 0; k < 4; k++) begin
      if (!c.any && tier[k] != 0) begin
        c.any  = 1;
        c.tier = k;
      end
    end
    if (!c.any) return c;
    members = tier[c.tier];

    case (c.tier)
      0: begin
        c.way = 99;
        for (int w = 15; w >= 0; w--) if (members[w] && !locked[w]) c.way = w;
        c.found = c.way != 99;
        if (!c.found) for (int w = 15; w >= 0; w--) if (members[w]) c.way = w;
      end
      1, 2: begin
        max_all  = 0;
        max_free = 0;
        c.found  = 0;
        for (int w = 0; w < 16; w++) begin
          if (members[w] && model_row[set][w].rrpv > max_all) max_all = model_row[set][w].rrpv;
          if (members[w] && !locked[w]) begin
            if (!c.found || model_row[set][w].rrpv > max_free) begin
              max_free = model_row[set][w].rrpv;
              best = w;
            end
            c.found = 1;
          end
        end
        if (c.found) begin
          c.way = best;
        end else begin
          for (int w = 15; w >= 0; w--) begin
            if (members[w] && model_row[set][w].rrpv == max_all) c.way = w;
          end
        end
        c.age = 3 - max_all;
      end
      default: begin
        start   = model_lfsr[3:0];
        c.found = 0;
        for (int i = 0; i < 16; i++) begin
          if (!c.found && members[(start+i)%16] && !locked[(start+i)%16]) begin
            c.found = 1;
            c.way   = (start + i) % 16;
          end
        end
        if (!c.found) begin
          for (int i = 15; i >= 0; i--) if (members[(start+i)%16]) c.way = (start + i) % 16;
        end
      end
    endcase

    c.brrip  = is_brrip_leader(set) || (!is_srrip_leader(set) && model_psel >= 512);
    c.insert = (c.brrip && model_count != 0) ? 3 : 2;
    return c;
  endfunction

  // ---------------------------------------------------------------------
  // Passes in flight
  // ---------------------------------------------------------------------

  typedef struct {
    bit           valid;
    pass_t        pass;
    lock_answer_t answer;
    slice_cfg_t   cfg;       // as sampled on entry to T3
    int unsigned  t3_cycle;
  } record_t;

  // Seed load seen at the inputs, applied to the first pass entering T3
  // after it
  bit                      load_pending = 0;
  int unsigned             load_cycle;
  logic         [    15:0] pending_seed;

  record_t                 stage                    [     1:5];

  // Outputs of the last three cycles
  logic                    history_read_valid       [       3];
  data_read_t              history_read             [       3];
  error_event_t            history_error            [       3];

  // Traffic shape, set by the scenario
  bit                      traffic_on = 0;
  int unsigned             issue_percent = 80;
  int unsigned             lock_percent = 8;
  int unsigned             way_lock_percent = 30;
  int unsigned             all_lock_percent = 4;
  int unsigned             wb_busy_percent = 8;
  int unsigned             lock_replay_percent = 30;
  int unsigned             read_weight = 60;
  int unsigned             issued = 0;
  int unsigned             first_pass_cycle = 0;
  bit                      first_pass_pending = 0;
  int                      force_pool = -1;
  bit                      force_init = 0;

  int unsigned             pool_set                 [PoolSets];
  logic         [TagW-1:0] pool_tag                 [PoolSets] [PoolTags];

  task automatic build_pool();
    int unsigned n;
    n = 0;
    // Two leaders of each kind, then followers
    for (int s = 0; s < SETS && n < 2; s++) if (is_srrip_leader(s) && s > 0) pool_set[n++] = s;
    for (int s = 0; s < SETS && n < 4; s++) if (is_brrip_leader(s)) pool_set[n++] = s;
    while (n < PoolSets) begin
      int unsigned s;
      bit taken;
      s = $urandom_range(SETS - 1);
      taken = is_srrip_leader(s) || is_brrip_leader(s);
      for (int i = 0; i < n; i++) if (pool_set[i] == s) taken = 1;
      if (!taken) pool_set[n++] = s;
    end
    for (int i = 0; i < PoolSets; i++) begin
      for (int t = 0; t < PoolTags; t++) begin
        pool_tag[i][t] = {$urandom(), $urandom()};
      end
    end
  endtask

  function automatic pass_t random_pass(int unsigned pool_index);
    pass_t       p;
    int unsigned roll;
    int unsigned set;
    p = '0;
    set = pool_set[pool_index];
    p.set = set_t'(set);
    p.line_addr = make_line(pool_tag[pool_index][$urandom_range(PoolTags-1)], set);
    p.tracker = tracker_id_t'($urandom_range(Trackers - 1));
    p.agent = agent_id_t'(($urandom_range(9) == 0) ? 16 : $urandom_range(11));
    p.cls = class_id_t'($urandom_range(3));
    p.txn_id = txn_id_t'($urandom());
    p.way = way_t'($urandom());
    roll = $urandom_range(999);
    if (roll < 60) begin
      p.kind = PassComplete;
      p.update.state = llc_state_e'($urandom_range(2));
      if (p.update.state != LlcInvalid) begin
        case ($urandom_range(
            2
        ))
          0: ;
          1: begin
            p.update.owner = core_id_t'($urandom());
            p.update.core_valid = core_vec_t'(1) << p.update.owner;
            p.update.owner_valid = $urandom_range(1);
          end
          default: p.update.core_valid = core_vec_t'($urandom());
        endcase
      end
      // A completion only finishes a way its tracker holds, so it never
      // brings an invalid way back with a stale tag
      if (model_row[set][p.way].state == 0) p.update = '0;
    end else if (roll < 80) begin
      p.kind = PassMaint;
      p.maint_kind = maint_kind_e'($urandom_range(3));
    end else if (roll < 82) begin
      p.kind = PassInit;
    end else begin
      p.kind = PassLookup;
      roll   = $urandom_range(99);
      if (roll < read_weight / 2) p.opcode = OpReadShared;
      else if (roll < read_weight * 3 / 4) p.opcode = OpReadUnique;
      else if (roll < read_weight) p.opcode = OpReadOnce;
      else if (roll < read_weight + (100 - read_weight) / 3) p.opcode = OpEvictClean;
      else if (roll < 94) p.opcode = OpWriteBackDirty;
      else if (roll < 96) p.opcode = OpCleanUnique;
      else if (roll < 98) p.opcode = OpCleanShared;
      else p.opcode = OpCleanInvalid;
      // Atomic and WriteStash are decided by rules this model does not
      // hold; the directory decision's own bench covers them
    end
    return p;
  endfunction

  function automatic lock_answer_t random_answer();
    lock_answer_t a;
    a = '0;
    a.line_locked = $urandom_range(99) < lock_percent;
    a.tail.wb = $urandom_range(1);
    a.tail.id = tracker_id_t'($urandom_range(Trackers - 1));
    if ($urandom_range(99) < all_lock_percent) begin
      a.way_locked = '1;
    end else if ($urandom_range(99) < way_lock_percent) begin
      for (int w = 0; w < 16; w++) a.way_locked[w] = $urandom_range(4) == 0;
    end
    return a;
  endfunction

  // ---------------------------------------------------------------------
  // T5 check of one pass
  // ---------------------------------------------------------------------

  function automatic string entry_text(dir_entry_t e);
    return $sformatf(
        "tag %h st %0d cv %h ov %0d own %0d cls %0d rrpv %0d",
        e.tag,
        e.state,
        e.core_valid,
        e.owner_valid,
        e.owner,
        e.cls,
        e.rrpv
    );
  endfunction

  task automatic check_entry(string what, dir_entry_t got, mentry_t want);
    if (got !== as_dir(want)) begin
      fail($sformatf("%s: got %s, expected %s", what, entry_text(got), entry_text(as_dir(want))));
    end
  endtask

  task automatic check_t5(record_t r);
    pass_t               p;
    lock_answer_t        a;
    int unsigned         set;
    mentry_t             row                [16];
    mentry_t             new_row            [16];
    bit                  uncorr             [16];
    bit                  single             [16];
    logic         [15:0] usable;
    bit                  set_error;
    bit                  hit;
    int unsigned         hit_way;
    outcome_e            outcome;
    bit                  check_way;
    int unsigned         way;
    bit                  exp_hit;
    bit                  park_line_valid;
    logic         [39:0] park_line;
    bit                  victim_valid;
    mentry_t             victim;
    logic         [39:0] victim_line;
    bit                  needs_wb;
    bit                  commit;
    bit                  data_read_expected;
    decision_t           d;
    choice_t             c;
    error_kind_e         error_kind;
    int unsigned         error_way;
    logic         [15:0] me;
    bit                  is_cross;

    p   = r.pass;
    a   = r.answer;
    set = p.set;
    if (load_pending && r.t3_cycle > load_cycle) begin
      model_lfsr   = pending_seed;
      load_pending = 0;
      cover_seed_in_traffic++;
    end
    for (int w = 0; w < 16; w++) begin
      row[w] = model_row[set][w];
      uncorr[w] = model_uncorr[set][w];
      single[w] = model_single[set][w];
      usable[w] = !uncorr[w] && row[w].state != 0;
      new_row[w] = row[w];
    end
    set_error = 0;
    for (int w = 0; w < 16; w++) set_error |= uncorr[w];

    // Error event of the row read, one cycle ago
    error_kind = EvNone;
    for (int w = 15; w >= 0; w--) begin
      if (single[w]) begin
        error_kind = EvTagCorrected;
        error_way  = w;
      end
    end
    for (int w = 15; w >= 0; w--) begin
      if (uncorr[w]) begin
        error_kind = EvTagUncorr;
        error_way  = w;
      end
    end
    if (p.kind == PassInit) error_kind = EvNone;
    if (error_kind == EvNone) begin
      if (history_error[1].valid) fail("unexpected error event");
    end else begin
      if (!history_error[1].valid || history_error[1].kind != error_kind
          || history_error[1].way != way_t'(error_way) || history_error[1].set != 11'(set)) begin
        fail($sformatf(
             "error event: got v%0d kind %0d way %0d, expected kind %0d way %0d",
             history_error[1].valid,
             history_error[1].kind,
             history_error[1].way,
             error_kind,
             error_way
             ));
      end
      if (error_kind == EvTagCorrected) cover_corrected_event++;
      else cover_uncorr_event++;
      for (int w = 0; w < 16; w++) if (single[w] && error_kind == EvTagUncorr) cover_mixed_errors++;
    end

    hit = 0;
    hit_way = 0;
    for (int w = 0; w < 16; w++) begin
      if (usable[w] && row[w].tag == tag_of(p.line_addr)) begin
        if (hit) fail("model: two ways hold one tag");
        hit = 1;
        hit_way = w;
      end
    end

    outcome = OutcomeDone;
    check_way = 0;
    way = 0;
    exp_hit = 0;
    park_line_valid = 0;
    park_line = '0;
    victim_valid = 0;
    victim = '0;
    victim_line = '0;
    needs_wb = 0;
    commit = 0;
    data_read_expected = 0;
    d = '{default: 0};
    c = '{default: 0};
    me = (p.agent < 16) ? 16'(1) << p.agent : '0;

    case (p.kind)
      PassInit: begin
        if (set_error) cover_init_clears++;
        for (int w = 0; w < 16; w++) begin
          new_row[w] = '0;
          uncorr[w]  = 0;
        end
      end

      PassComplete: begin
        check_way = 1;
        way = p.way;
        if (!uncorr[way]) begin
          new_row[way].state = 2'(p.update.state);
          new_row[way].cv = p.update.core_valid;
          new_row[way].ov = p.update.owner_valid;
          new_row[way].owner = p.update.owner;
        end
      end

      PassMaint: begin
        if (p.maint_kind == MaintFlushWay) begin
          if (a.way_locked[p.way]) begin
            outcome = OutcomeParkWay;
            park_line_valid = 1;
            park_line = make_line(row[p.way].tag, set);
          end else begin
            check_way = 1;
            way = p.way;
          end
        end else if (p.maint_kind == MaintScrub) begin
          // A scrub step skips a locked way and ignores line locks
          check_way = 1;
          way = p.way;
        end else if (a.line_locked) begin
          outcome = OutcomePark;
          park_line_valid = 1;
          park_line = p.line_addr;
        end else begin
          exp_hit = hit;
          check_way = hit;
          way = hit_way;
        end
      end

      default: begin
        if (a.line_locked) begin
          outcome = OutcomePark;
          park_line_valid = 1;
          park_line = p.line_addr;
        end else begin
          d = decide(p.opcode, p.agent, p.cls, hit, row[hit_way], set_error);
          if (d.error) begin
            outcome = OutcomeError;
            if (d.err == ErrTag) cover_err_tag++;
          end else if (hit) begin
            exp_hit = 1;
            check_way = 1;
            way = hit_way;
            if (d.write_way) new_row[way] = d.entry;
            new_row[way].tag   = row[way].tag;
            new_row[way].rrpv  = (p.opcode inside {OpCleanShared, OpCleanInvalid}) ?
                row[way].rrpv : 2'd0;
            data_read_expected = d.read_array;
            if (set_error) cover_hit_beside_error++;
            if (p.opcode inside {OpCleanShared, OpCleanInvalid} && row[way].rrpv != 0)
              cover_clean_keeps_rrpv++;
          end else if (d.allocate) begin
            c = choose(set, p.agent, p.cls, p.opcode, a.way_locked, r.cfg);
            if (!c.any) begin
              fail("model: allocation with no candidate");
            end else if (!c.found) begin
              outcome = OutcomeParkWay;
              park_line_valid = 1;
              park_line = make_line(row[c.way].tag, set);
              cover_tier_park[c.tier]++;
            end else begin
              way = c.way;
              check_way = 1;
              victim_valid = usable[way];
              victim = row[way];
              victim_line = make_line(row[way].tag, set);
              needs_wb = victim_valid && (victim.state == 2'(LlcDirty) || victim.ov);
              if (needs_wb && !wb_free) begin
                outcome = OutcomeReplay;
                victim_valid = 0;
                cover_wb_replay++;
              end else begin
                commit = 1;
                if (needs_wb) cover_wb_taken++;
                cover_tier_fill[c.tier]++;
                if (c.age != 0) cover_aging++;
                if (r.cfg.masks_on && r.cfg.way_mask[p.cls] != '1) cover_masked_fill++;
                for (int w = 0; w < 16; w++) begin
                  if (usable[w])
                    new_row[w].rrpv = 2'((row[w].rrpv + c.age > 3) ? 3 : row[w].rrpv + c.age);
                end
                new_row[way] = d.entry;
                new_row[way].tag = tag_of(p.line_addr);
                new_row[way].rrpv = 2'(c.insert);
              end
            end
          end
        end
      end
    endcase

    // Result, as the lock table and the trackers see it
    if (!lock_result.valid) begin
      fail("no result at T5");
      return;
    end
    if (lock_result.kind != p.kind || lock_result.tracker != p.tracker
        || (lock_result.line_addr != p.line_addr &&
            !(p.kind == PassMaint && p.maint_kind inside {MaintFlushWay, MaintScrub}))
        || lock_result.set != p.set
        || lock_result.agent != p.agent || lock_result.cls != p.cls
        || (p.kind == PassLookup && lock_result.opcode != p.opcode)) begin
      fail("result does not carry its pass");
    end
    if (lock_result.outcome != outcome) begin
      fail($sformatf(
           "set %0d kind %0d op %0d: outcome %0d, expected %0d",
           set,
           p.kind,
           p.opcode,
           lock_result.outcome,
           outcome
           ));
    end
    if (result.outcome != (replay ? OutcomeReplay : outcome)) begin
      fail("result_o outcome does not follow replay_i");
    end
    if (replay) cover_lock_replay++;
    cover_outcome[outcome]++;
    // The hit flag reports the tag match of a lookup, whatever the outcome
    exp_hit = hit && (p.kind == PassLookup ||
                      (p.kind == PassMaint && !(p.maint_kind inside {MaintFlushWay, MaintScrub})));
    // A flush or scrub step of a valid, unlocked way reports its line as a hit
    if (p.kind == PassMaint && p.maint_kind inside {MaintFlushWay, MaintScrub}) begin
      exp_hit = !a.way_locked[p.way] && !uncorr[p.way] && row[p.way].state != 0;
      if (exp_hit && lock_result.line_addr != make_line(row[p.way].tag, set)) begin
        fail($sformatf("way %0d of a way step reports line %h", p.way, lock_result.line_addr));
      end
      if (exp_hit && p.maint_kind == MaintFlushWay) cover_flush_hit++;
      if (p.maint_kind == MaintScrub) begin
        if (exp_hit) cover_scrub_hit++;
        else if (a.way_locked[p.way] && !uncorr[p.way] && row[p.way].state != 0)
          cover_scrub_locked++;
        else cover_scrub_invalid++;
      end
    end
    if (p.kind inside {PassLookup, PassMaint} && lock_result.hit != exp_hit) begin
      fail($sformatf("hit %0d, expected %0d", lock_result.hit, exp_hit));
    end
    if (check_way && outcome inside {OutcomeDone}) begin
      if (lock_result.way != way_t'(way)) begin
        fail($sformatf("way %0d, expected %0d", lock_result.way, way));
      end
      // An uncorrectable way has no entry to report
      if (!uncorr[way]) begin
        check_entry($sformatf("set %0d kind %0d way %0d: old entry", set, p.kind, way),
                    lock_result.old_entry, row[way]);
      end
    end
    if (p.kind == PassLookup && outcome inside {OutcomeDone, OutcomeError}) begin
      if (lock_result.action.error != d.error || lock_result.action.allocate != (d.allocate && !hit)
          || lock_result.action.read_array != d.read_array
          || (d.error && lock_result.action.err != d.err)) begin
        fail($sformatf(
             "op %0d agent %0d hit %0d: decision error %0d allocate %0d read %0d, expected %0d %0d %0d",
             p.opcode,
             p.agent,
             hit,
             lock_result.action.error,
             lock_result.action.allocate,
             lock_result.action.read_array,
             d.error,
             d.allocate,
             d.read_array
             ));
      end
    end
    if (lock_result.victim_valid != victim_valid) begin
      fail($sformatf("victim valid %0d, expected %0d", lock_result.victim_valid, victim_valid));
    end else if (victim_valid) begin
      if (lock_result.victim_line != victim_line) fail("victim line");
      check_entry("victim entry", lock_result.victim_entry, victim);
    end
    if (park_line_valid && lock_result.park_line != park_line) begin
      fail($sformatf("park line %h, expected %h", lock_result.park_line, park_line));
    end
    if (outcome == OutcomePark && lock_result.park_holder != a.tail) fail("park holder");

    // Writeback entry
    if (wb_alloc_valid != (commit && needs_wb) || lock_result.victim_wb != (commit && needs_wb)) begin
      fail($sformatf("writeback entry %0d, expected %0d", wb_alloc_valid, commit && needs_wb));
    end else if (wb_alloc_valid) begin
      if (wb_alloc.line_addr != victim_line || wb_alloc.wb_id != wb_id
          || lock_result.victim_wb_id != wb_id || wb_alloc.tracker != p.tracker) begin
        fail("writeback entry fields");
      end
    end

    // Victim event
    is_cross = (victim.cv & ~me) != 0;
    if (victim_event.valid != (commit && victim_valid)) begin
      fail($sformatf("victim event %0d, expected %0d", victim_event.valid, commit && victim_valid));
    end else if (victim_event.valid) begin
      if (victim_event.tier != victim_tier_e'(c.tier) || victim_event.agent != p.agent
          || victim_event.cls != p.cls || victim_event.victim_core_valid != victim.cv
          || victim_event.cross_core != is_cross) begin
        fail($sformatf(
             "victim event tier %0d is_cross %0d, expected %0d %0d",
             victim_event.tier,
             victim_event.cross_core,
             c.tier,
             is_cross
             ));
      end
      if (is_cross) cover_cross_core++;
    end

    // Hit data read, one cycle ago
    if (history_read_valid[1] != data_read_expected) begin
      fail($sformatf("data read %0d, expected %0d", history_read_valid[1], data_read_expected));
    end else if (data_read_expected) begin
      cover_data_read++;
      if (history_read[1].set != p.set || history_read[1].way != way_t'(way)
          || history_read[1].dest != DestResponse || history_read[1].tracker != p.tracker
          || history_read[1].header.agent != p.agent || history_read[1].header.txn_id != p.txn_id
          || history_read[1].header.handle != {1'b0, p.tracker}
          || history_read[1].header.state != d.grant) begin
        fail("data read fields");
      end
    end

    // Replacement state before this pass commits
    if (u_dut.u_victim.lfsr_q != model_lfsr || u_dut.u_victim.psel_q != 10'(model_psel)
        || u_dut.u_victim.brrip_count_q != 5'(model_count)) begin
      fail($sformatf(
           "lfsr %h psel %0d count %0d, expected %h %0d %0d",
           u_dut.u_victim.lfsr_q,
           u_dut.u_victim.psel_q,
           u_dut.u_victim.brrip_count_q,
           model_lfsr,
           model_psel,
           model_count
           ));
    end

    // A pass that leaves no trace writes its row back as read
    if (outcome != OutcomeDone || p.kind == PassMaint) begin
      for (int w = 0; w < 16; w++) new_row[w] = (p.kind == PassInit) ? '0 : row[w];
    end

    // Row write in this cycle
    for (int b = 0; b < 4; b++) begin
      if (b == set % 4) begin
        if (!bank_request[b] || !bank_write[b] || bank_address[b] != (SetBits - 2)'(set / 4)) begin
          fail($sformatf("no row write to bank %0d at T5", b));
        end
      end else if (bank_request[b] && bank_write[b]) begin
        fail($sformatf("stray write to bank %0d", b));
      end
    end

    // Model update, then the injection that lands on this row
    for (int w = 0; w < 16; w++) begin
      model_row[set][w] = new_row[w];
      model_uncorr[set][w] = uncorr[w];
      model_single[set][w] = 0;
    end
    check_row(set, new_row, uncorr);
    if (commit) begin
      if (c.tier == 3) model_lfsr = lfsr_next(model_lfsr);
      if (is_srrip_leader(set)) begin
        cover_srrip_leader_fill++;
        if (model_psel < 1023) model_psel++;
      end else if (is_brrip_leader(set)) begin
        cover_brrip_leader_fill++;
        if (model_psel > 0) model_psel--;
      end else if (c.brrip) begin
        cover_follower_brrip++;
      end else begin
        cover_follower_srrip++;
      end
      if (c.brrip) begin
        if (model_count == 0) cover_brrip_at_2++;
        model_count = (model_count + 1) % 32;
      end
    end
  endtask

  // Check bits of a clean tag word: data bit i has the i-th odd-weight column of weight 3 or
  // more, in increasing weight and then value
  function automatic logic [CheckW-1:0] clean_check(logic [EntryW-1:0] data);
    logic [CheckW-1:0] check;
    int unsigned found;
    check = '0;
    found = 0;
    for (int unsigned weight = 3; weight <= CheckW; weight += 2) begin
      for (int unsigned value = 0; value < (1 << CheckW); value++) begin
        if ($countones(value) == weight && found < EntryW) begin
          if (data[found]) check ^= CheckW'(value);
          found++;
        end
      end
    end
    return check;
  endfunction

  // The row written at T5, with the injection that lands on it
  task automatic check_row(int unsigned set, mentry_t new_row[16], bit uncorr[16]);
    int target;
    logic [CodeW-1:0] expected_code;
    target = -1;
    if (model_inject != InjectNone) begin
      for (int w = 15; w >= 0; w--) if (!uncorr[w] && new_row[w].state != 0) target = w;
    end
    for (int w = 0; w < 16; w++) begin
      if (uncorr[w]) begin
        if (!written_uncorrectable[w]
            || (model_raw_known[set][w] && written_code[w] !== model_raw[set][w])) begin
          fail($sformatf("set %0d way %0d: uncorrectable way not written back as read", set, w));
        end
      end else if (w == target && model_inject == InjectTagSingle) begin
        expected_code = {clean_check(new_row[w]), EntryW'(new_row[w])} ^ model_inject_flip;
        if (!written_corrected[w] || written_data[w] !== new_row[w]
            || written_code[w] !== expected_code) begin
          fail($sformatf("set %0d way %0d: single-bit injection wrote %h, expected %h", set, w,
                         written_code[w], expected_code));
        end
        model_single[set][w] = 1;
      end else if (w == target) begin
        expected_code = {clean_check(new_row[w]), EntryW'(new_row[w])} ^ model_inject_flip;
        if (!written_uncorrectable[w] || written_code[w] !== expected_code) begin
          fail($sformatf("set %0d way %0d: double-bit injection wrote %h, expected %h", set, w,
                         written_code[w], expected_code));
        end
        model_uncorr[set][w] = 1;
        model_raw[set][w] = written_code[w];
        model_raw_known[set][w] = 1;
      end else if (written_corrected[w] || written_uncorrectable[w]
          || written_data[w] !== new_row[w]) begin
        fail($sformatf("set %0d way %0d: wrote %h, expected %h", set, w, written_data[w], new_row[w]
             ));
      end
    end
    if (target >= 0) begin
      if (model_inject == InjectTagSingle) cover_injected_single++;
      else cover_injected_double++;
      if (model_inject_flip[EntryW-1:0] != '0) cover_injected_data_bit++;
      if (model_inject_flip[CodeW-1:EntryW] != '0) cover_injected_check_bit++;
      model_inject = InjectNone;
    end
  endtask

  // ---------------------------------------------------------------------
  // Cycle loop: inputs change at the falling edge, checks at the rising edge
  // ---------------------------------------------------------------------

  task automatic clear_stages();
    for (int i = 1; i <= 5; i++) stage[i].valid = 0;
    for (int i = 0; i < 3; i++) begin
      history_read_valid[i] = 0;
      history_error[i] = '0;
    end
  endtask

  function automatic bit stages_empty();
    for (int i = 1; i <= 5; i++) if (stage[i].valid) return 0;
    return 1;
  endfunction

  // Stage i holds the pass in Ti during the cycle that ends at the next
  // rising edge
  always @(negedge clk) begin
    if (rst_n && init_done) begin
      for (int i = 5; i > 1; i--) stage[i] = stage[i-1];
      stage[1].valid = 0;

      // Lock answer, registered by the lock table into T3
      answer = random_answer();
      if (stage[3].valid) stage[3].answer = answer;

      // Next pass, kept off the busy sets and off the bank written at T5
      pass_valid = 1'b0;
      if ((traffic_on && $urandom_range(
              99
          ) < issue_percent) || first_pass_pending || force_pool >= 0) begin
        for (int attempt = 0; attempt < 4 && !stage[1].valid; attempt++) begin
          int unsigned pick;
          bit          busy;
          pick = (force_pool >= 0) ? force_pool : $urandom_range(PoolSets - 1);
          busy = 0;
          for (int i = 2; i <= 5; i++) begin
            if (stage[i].valid && stage[i].pass.set == set_t'(pool_set[pick])) busy = 1;
          end
          if (stage[5].valid && stage[5].pass.set[1:0] == 2'(pool_set[pick])) busy = 1;
          if (!busy) begin
            stage[1].valid = 1;
            stage[1].pass  = random_pass(pick);
            if (force_pool >= 0) begin
              if (force_init) stage[1].pass.kind = PassInit;
              else if (stage[1].pass.kind == PassInit) stage[1].pass.kind = PassComplete;
              force_pool = -1;
              force_init = 0;
            end
            pass_valid = 1'b1;
            pass = stage[1].pass;
            issued++;
          end
        end
        first_pass_pending = 0;
      end

      wb_free = $urandom_range(99) >= wb_busy_percent;
      wb_id = wb_id_t'($urandom_range(39));
      replay_coin = $urandom_range(99) < lock_replay_percent;
    end
  end

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      for (int i = 2; i > 0; i--) begin
        history_read_valid[i] = history_read_valid[i-1];
        history_read[i] = history_read[i-1];
        history_error[i] = history_error[i-1];
      end
      history_read_valid[0] = data_read_valid;
      history_read[0] = data_read;
      history_error[0] = error_event;

      if (stage[2].valid) stage[2].cfg = cfg;
      if (stage[3].valid) stage[3].t3_cycle = cycle;
      if (cfg.lfsr_load) begin
        load_pending = 1;
        load_cycle   = cycle;
        pending_seed = cfg.lfsr_seed;
      end

      // T1 read
      if (stage[1].valid) begin
        int unsigned b;
        b = stage[1].pass.set % 4;
        if (!bank_request[b] || bank_write[b]
            || bank_address[b] != (SetBits-2)'(stage[1].pass.set / 4)) begin
          fail("no bank read at T1");
        end
      end

      // T2 lock lookup
      if (stage[2].valid && stage[2].pass.kind inside {PassLookup, PassMaint}) begin
        if (!query_valid || query.line_addr != stage[2].pass.line_addr
            || query.set != stage[2].pass.set || query.tracker != stage[2].pass.tracker) begin
          fail("lock query at T2");
        end
      end else if (query_valid) begin
        fail("stray lock query");
      end

      // T5, and nothing where no pass is
      if (stage[5].valid) begin
        check_t5(stage[5]);
      end else if (lock_result.valid || wb_alloc_valid || victim_event.valid) begin
        fail("stray T5 output");
      end
      if (!stage[4].valid && data_read_valid) fail("stray data read");
      if (!stage[4].valid && error_event.valid) fail("stray error event");
      if (!stage[1].valid && !stage[5].valid && bank_request != '0) fail("stray bank access");
    end
  end

  // ---------------------------------------------------------------------
  // Reset walk
  // ---------------------------------------------------------------------

  // Each bank writes rows 0 to SETS/4 - 1 with zeros, one a cycle, then
  // init_done rises and a pass is issued in that same cycle
  task automatic reset_and_walk(int unsigned low_cycles);
    int unsigned walked;
    rst_n = 1'b0;
    traffic_on = 0;
    pass_valid = 1'b0;
    clear_stages();
    model_reset();
    repeat (low_cycles) @(negedge clk);
    if (init_done) fail("init_done during reset");
    rst_n = 1'b1;
    first_pass_pending = 1;
    walked = 0;
    while (!init_done && walked <= BankRows + 1) begin
      if (init_done_next != (walked == BankRows - 1)) begin
        fail($sformatf("next init flag %b at row %0d", init_done_next, walked));
      end
      for (int b = 0; b < 4; b++) begin
        if (!bank_request[b] || !bank_write[b] || bank_address[b] != (SetBits-2)'(walked)
            || bank_wdata[b] != '0) begin
          fail($sformatf("reset walk: bank %0d row %0d", b, walked));
        end
      end
      walked++;
      @(negedge clk);
    end
    if (walked != BankRows) fail($sformatf("reset walk took %0d cycles", walked));
    @(posedge clk);
    if (first_pass_pending || !stage[1].valid || !pass_valid) begin
      fail("no pass in the first cycle after the walk");
    end
  endtask

  // ---------------------------------------------------------------------
  // Scenario
  // ---------------------------------------------------------------------

  task automatic run_passes(int unsigned count);
    int unsigned target;
    target = issued + count;
    traffic_on = 1;
    while (issued < target) @(negedge clk);
    traffic_on = 0;
    wait_idle();
  endtask

  task automatic wait_idle();
    repeat (7) @(negedge clk);
    if (!stages_empty()) fail("pipeline did not drain");
  endtask

  task automatic force_pass(int unsigned pool_index, bit init);
    force_init = init;
    force_pool = pool_index;
    while (force_pool >= 0) @(negedge clk);
    wait_idle();
  endtask

  task automatic randomize_config(bit secure, bit masks_on, bit random_quotas);
    cfg.mode = secure ? ModeSecure : ModeDrrip;
    cfg.masks_on = masks_on;
    for (int k = 0; k < 16; k++) begin
      cfg.way_mask[k] = 16'($urandom());
      if ($urandom_range(3) == 0) cfg.way_mask[k] = 16'h00F0 << ($urandom_range(2) * 4);
      if (cfg.way_mask[k] == 0) cfg.way_mask[k] = 16'h0001;
      cfg.quota[k] = random_quotas ? 5'($urandom_range(16)) : 5'd16;
    end
  endtask

  // Configuration changes here only while the pipeline is empty
  task automatic set_config(victim_mode_e mode, bit masks_on, bit random_quotas);
    cfg.mode = mode;
    cfg.masks_on = masks_on;
    for (int k = 0; k < 16; k++) begin
      cfg.way_mask[k] = 16'($urandom());
      if ($urandom_range(3) == 0) cfg.way_mask[k] = 16'h00F0 << ($urandom_range(2) * 4);
      if (cfg.way_mask[k] == 0) cfg.way_mask[k] = 16'h0001;
      cfg.quota[k] = random_quotas ? 5'($urandom_range(16)) : 5'd16;
    end
    repeat (3) @(negedge clk);
  endtask

  task automatic load_seed(logic [15:0] seed);
    cfg.lfsr_seed = seed;
    cfg.lfsr_load = 1'b1;
    @(negedge clk);
    cfg.lfsr_load = 1'b0;
    repeat (4) @(negedge clk);
    model_lfsr = seed;
  endtask

  // Bit bit_index of the code word, and for two bits the next one up, wrapping to bit 0. The
  // word and beat fields are for the data array and must not matter here.
  task automatic arm_injection(inject_kind_e kind, int unsigned bit_index);
    inject.kind = kind;
    inject.bit_index = InjectBitW'(bit_index);
    inject.word = 2'($urandom);
    inject.beat = 1'($urandom);
    inject.arm = 1'b1;
    @(negedge clk);
    inject = '0;
    repeat (2) @(negedge clk);
    model_inject = kind;
    model_inject_flip = '0;
    model_inject_flip[bit_index] = 1'b1;
    if (kind == InjectTagDouble) model_inject_flip[(bit_index+1)%CodeW] = 1'b1;
  endtask

  // Any bit, with the last bit of the word drawn more often than its share
  function automatic int unsigned random_tag_bit();
    return ($urandom_range(3) == 0) ? CodeW - 1 : $urandom_range(CodeW - 1);
  endfunction

  task automatic require(string name, int unsigned count);
    if (count == 0) fail($sformatf("not covered: %s", name));
    else $display("  %s: %0d", name, count);
  endtask

  initial begin
    cfg = '0;
    cfg.mode = ModeDrrip;
    cfg.lfsr_seed = 16'hACE1;
    for (int k = 0; k < 16; k++) begin
      cfg.way_mask[k] = '1;
      cfg.quota[k] = 5'd16;
    end
    inject = '0;
    pass = '0;
    answer = '0;
    wb_free = 1'b1;
    wb_id = '0;
    replay_coin = 1'b0;
    build_pool();

    // Reset walk, then an access in the first cycle after it
    reset_and_walk(3);
    wait_idle();
    reset_and_walk(2);
    wait_idle();

    // DRRIP, no locks first, then with locks and writeback pressure
    lock_percent = 0;
    way_lock_percent = 0;
    all_lock_percent = 0;
    wb_busy_percent = 0;
    run_passes(PASSES / 6);
    lock_percent = 8;
    way_lock_percent = 30;
    all_lock_percent = 4;
    wb_busy_percent = 10;
    run_passes(PASSES / 6);

    // Secure tiers, quotas, masks
    set_config(ModeSecure, 1'b0, 1'b0);
    read_weight = 90;
    run_passes(PASSES / 6);
    set_config(ModeSecure, 1'b0, 1'b1);
    load_seed(16'h1234);
    run_passes(PASSES / 6);
    set_config(ModeSecure, 1'b1, 1'b1);
    read_weight = 70;
    run_passes(PASSES / 6);
    set_config(ModeDrrip, 1'b1, 1'b0);
    run_passes(PASSES / 12);

    // Configuration and seed changes with misses in flight
    traffic_on = 1;
    for (int change = 0; change < 40; change++) begin
      repeat ($urandom_range(5, 40)) @(negedge clk);
      randomize_config($urandom_range(1), $urandom_range(1), 1'b1);
      if ($urandom_range(2) == 0) begin
        cfg.lfsr_seed = 16'($urandom_range(1, 65535));
        cfg.lfsr_load = 1'b1;
        @(negedge clk);
        cfg.lfsr_load = 1'b0;
      end
    end
    traffic_on = 0;
    wait_idle();

    // Tag errors: single, then double, with traffic between
    set_config(ModeSecure, 1'b0, 1'b1);
    for (int round = 0; round < 6; round++) begin
      arm_injection((round % 3 == 2) ? InjectTagDouble : InjectTagSingle,
                    (round < 2) ? round * (CodeW - 1) : random_tag_bit());
      run_passes(PASSES / 60);
    end

    // A corrected and an uncorrectable way in one row, then an init pass
    // over the bad way
    for (int round = 0; round < 3; round++) begin
      int unsigned target;
      target = $urandom_range(PoolSets - 1);
      arm_injection(InjectTagDouble, random_tag_bit());
      force_pass(target, 1'b0);
      arm_injection(InjectTagSingle, random_tag_bit());
      force_pass(target, 1'b0);
      force_pass(target, 1'b0);
      force_pass(target, 1'b1);
      run_passes(PASSES / 100);
    end

    // Reset in mid-traffic, then traffic again
    traffic_on = 1;
    repeat (37) @(negedge clk);
    reset_and_walk(2);
    set_config(ModeSecure, 1'b1, 1'b1);
    run_passes(PASSES / 12);

    $display("tb_tag_pipe: %0d passes, coverage:", issued);
    require("fill tier 1 (invalid)", cover_tier_fill[0]);
    require("fill tier 2 (DRRIP)", cover_tier_fill[1]);
    require("fill tier 3 (own)", cover_tier_fill[2]);
    require("fill tier 4 (random)", cover_tier_fill[3]);
    require("park tier 1", cover_tier_park[0]);
    require("park tier 2", cover_tier_park[1]);
    require("park tier 3", cover_tier_park[2]);
    require("park tier 4", cover_tier_park[3]);
    require("outcome park", cover_outcome[OutcomePark]);
    require("outcome park way", cover_outcome[OutcomeParkWay]);
    require("outcome error", cover_outcome[OutcomeError]);
    require("outcome replay", cover_outcome[OutcomeReplay]);
    require("SRRIP leader fills", cover_srrip_leader_fill);
    require("BRRIP leader fills", cover_brrip_leader_fill);
    require("follower BRRIP fills", cover_follower_brrip);
    require("follower SRRIP fills", cover_follower_srrip);
    require("BRRIP insertion at 2", cover_brrip_at_2);
    require("aging", cover_aging);
    require("shield broken by quota", cover_shield_broken);
    require("masked fills", cover_masked_fill);
    require("flushed valid ways", cover_flush_hit);
    require("scrubbed valid ways", cover_scrub_hit);
    require("scrub steps on locked ways", cover_scrub_locked);
    require("scrub steps on invalid ways", cover_scrub_invalid);
    require("writeback entries", cover_wb_taken);
    require("writeback replays", cover_wb_replay);
    require("lock replays", cover_lock_replay);
    require("single-bit injections", cover_injected_single);
    require("double-bit injections", cover_injected_double);
    require("injections at a data bit", cover_injected_data_bit);
    require("injections at a check bit", cover_injected_check_bit);
    require("corrected events", cover_corrected_event);
    require("uncorrectable events", cover_uncorr_event);
    require("ErrTag misses", cover_err_tag);
    require("hits beside a bad way", cover_hit_beside_error);
    require("clean hits on a nonzero RRPV", cover_clean_keeps_rrpv);
    require("hit data reads", cover_data_read);
    require("cross-core victims", cover_cross_core);
    require("seed loads in traffic", cover_seed_in_traffic);
    require("corrected beside uncorrectable", cover_mixed_errors);
    require("init over a bad way", cover_init_clears);

    if (errors == 0) $display("tb_tag_pipe: PASS");
    else $error("tb_tag_pipe: FAIL, %0d errors", errors);
    $finish;
  end

endmodule
