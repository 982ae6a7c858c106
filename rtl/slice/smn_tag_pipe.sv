// Tag and directory pipeline of one slice
//
// Every pass reads its set's row in T1, corrects all 16 ways in T2, compares
// tags and takes the directory decision in T3, picks a victim in T4 and
// writes the whole row back in T5, where its result goes to the trackers and
// the lock table. The row lives in four single-port banks by set[1:0], one
// SECDED codeword a way. A way that cannot be corrected is written back as
// it was read, never matches and is never a victim, and a miss in its set
// is answered with an error. After reset we write every row invalid before
// the first pass.

`include "smn_assert.svh"

module smn_tag_pipe
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned SETS = 2048,
    parameter int unsigned TRACKERS = 48,
    parameter int unsigned SLICE_INDEX = 0
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  slice_cfg_t    cfg_i,
    input  slice_inject_t inject_i,
    output logic          init_done_o,
    output logic          init_done_next_o,

    // Stage A to T1
    input logic  pass_valid_i,
    input pass_t pass_i,

    // Lock lookup in T2, answer registered into T3
    output logic         query_valid_o,
    output lock_query_t  query_o,
    input  lock_answer_t answer_i,

    // Hit data read in T4
    output logic       data_read_valid_o,
    output data_read_t data_read_o,

    // T5: lock_result_o comes from flops for the lock table, whose replay_i
    // turns a park into a replay in result_o for the trackers
    output lookup_result_t lock_result_o,
    input  logic           replay_i,
    output lookup_result_t result_o,

    // Writeback entry for a victim with data that may come back
    input  logic      wb_free_i,
    input  wb_id_t    wb_alloc_id_i,
    output logic      wb_alloc_valid_o,
    output wb_alloc_t wb_alloc_o,

    output victim_event_t victim_event_o,
    output error_event_t  error_event_o
);

  localparam int unsigned SliceBits = (NUM_SLICES > 1) ? unsigned'($clog2(NUM_SLICES)) : 0;
  localparam int unsigned SetBits = unsigned'($clog2(SETS));
  localparam int unsigned TagW = LineAddrW - SliceBits - SetBits;
  localparam int unsigned BankRows = SETS / TagBanks;
  localparam int unsigned EntryW = TagW + unsigned'($bits(
      llc_state_e
  )) + NumCores + 1 + CoreW + ClassW + RrpvW;
  localparam int unsigned CheckW = (EntryW <= 57) ? 7 : (EntryW <= 120) ? 8 : 9;
  localparam int unsigned CodeW = EntryW + CheckW;
  localparam int unsigned RowW = Ways * CodeW;
  localparam line_addr_t SliceMask = line_addr_t'((1 << SliceBits) - 1);

  typedef logic [TagW-1:0] stored_tag_t;
  typedef logic [SetBits-1:0] set_index_t;
  typedef logic [1:0] bank_t;

  typedef struct packed {
    stored_tag_t tag;
    llc_state_e  state;
    core_vec_t   core_valid;
    logic        owner_valid;
    core_id_t    owner;
    class_id_t   cls;
    rrpv_t       rrpv;
  } entry_t;

  typedef entry_t [Ways-1:0] row_t;
  typedef logic [Ways-1:0][CheckW-1:0] row_check_t;
  typedef logic [Ways-1:0][CodeW-1:0] code_row_t;
  typedef logic [Ways-1:0][EntryW-1:0] data_row_t;

  // Helpers take whole structs and use only some of their fields
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic dir_entry_t to_dir(entry_t entry);
    dir_entry_t dir;
    dir.tag = tag_t'(entry.tag);
    dir.state = entry.state;
    dir.core_valid = entry.core_valid;
    dir.owner_valid = entry.owner_valid;
    dir.owner = entry.owner;
    dir.cls = entry.cls;
    dir.rrpv = entry.rrpv;
    return dir;
  endfunction

  // The tag field of a decision is ignored, the stored tag is kept
  function automatic entry_t from_dir(dir_entry_t dir, stored_tag_t tag, rrpv_t rrpv);
    entry_t entry;
    entry.tag = tag;
    entry.state = dir.state;
    entry.core_valid = dir.core_valid;
    entry.owner_valid = dir.owner_valid;
    entry.owner = dir.owner;
    entry.cls = dir.cls;
    entry.rrpv = rrpv;
    return entry;
  endfunction

  function automatic stored_tag_t tag_of(line_addr_t line);
    return line[LineAddrW-1-:TagW];
  endfunction

  // The low slice bits are not stored. They follow from the slice index and
  // the hash of the other bits, which is linear, so we split it into the
  // share of the tag and the share of the set.
  function automatic slice_id_t tag_share(stored_tag_t tag);
    line_addr_t line;
    line = '0;
    line[LineAddrW-1-:TagW] = tag;
    return slice_of(line, SliceBits);
  endfunction

  function automatic slice_id_t set_share(set_index_t set);
    line_addr_t line;
    line = '0;
    line[SliceBits+:SetBits] = set;
    return slice_of(line, SliceBits) ^ slice_id_t'(SLICE_INDEX);
  endfunction

  function automatic line_addr_t line_of(stored_tag_t tag, set_index_t set, slice_id_t low);
    line_addr_t line;
    line = line_addr_t'(low) & SliceMask;
    line[LineAddrW-1-:TagW] = tag;
    line[SliceBits+:SetBits] = set;
    return line;
  endfunction

  function automatic bank_t bank_of(set_t set);
    return set[1:0];
  endfunction

  function automatic logic owner_consistent(entry_t entry);
    return !entry.owner_valid || entry.core_valid == core_vec_t'(1) << entry.owner;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------

  logic t2_valid_q, t3_valid_q, t4_valid_q, t5_valid_q;
  pass_t t2_pass_q, t3_pass_q, t4_pass_q;
  lookup_result_t t5_result_q;

  // ---------------------------------------------------------------------
  // Tag banks: T1 read, T5 write, and the reset walk
  // ---------------------------------------------------------------------

  code_row_t write_row;
  logic [TagBanks-1:0][RowW-1:0] bank_rdata;

  smn_tag_banks #(
      .ROW_W    (RowW),
      .BANK_ROWS(BankRows)
  ) u_banks (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_o     (init_done_o),
      .init_done_next_o(init_done_next_o),
      .read_i          (pass_valid_i),
      .read_set_i      (pass_i.set),
      .write_i         (t5_valid_q),
      .write_set_i     (t5_result_q.set),
      .write_row_i     (RowW'(write_row)),
      .bank_rdata_o    (bank_rdata)
  );

  // ---------------------------------------------------------------------
  // T1 to T2
  // ---------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_valid_q <= 1'b0;
    end else begin
      t2_valid_q <= pass_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_valid_i) begin
      t2_pass_q <= pass_i;
    end
  end

  // ---------------------------------------------------------------------
  // T2: correction and lock lookup
  // ---------------------------------------------------------------------

  data_row_t read_data;
  row_check_t read_check;
  way_mask_t corrected;
  way_mask_t uncorrectable;
  logic [Ways:0][EntryW-1:0] encode_data;
  logic [Ways:0][CheckW-1:0] encode_check;
  data_row_t write_data;
  row_check_t write_check;
  logic [Ways-1:0][1:0] write_delta;
  logic [Ways-1:0][CodeW-1:0] write_flip;

  smn_tag_ecc_stage #(
      .DATA_W(EntryW),
      .WORDS (Ways + 1)
  ) u_ecc (
      .read_row_i     (code_row_t'(bank_rdata[bank_of(t2_pass_q.set)])),
      .read_data_o    (read_data),
      .read_check_o   (read_check),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable),
      .encode_data_i  (encode_data),
      .encode_check_o (encode_check),
      .write_data_i   (write_data),
      .write_check_i  (write_check),
      .write_delta_i  (write_delta),
      .write_flip_i   (write_flip),
      .write_row_o    (write_row)
  );

  assign query_valid_o = t2_valid_q
      && (t2_pass_q.kind == PassLookup || t2_pass_q.kind == PassMaint);
  assign query_o.line_addr = t2_pass_q.line_addr;
  assign query_o.set = t2_pass_q.set;
  assign query_o.tracker = t2_pass_q.tracker;


  // T2 to T3
  row_t       t3_row_q;
  row_check_t t3_check_q;
  way_mask_t  t3_uncorrectable_q;
  way_mask_t  t3_corrected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_valid_q <= 1'b0;
    end else begin
      t3_valid_q <= t2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t2_valid_q) begin
      t3_pass_q <= t2_pass_q;
      t3_row_q <= row_t'(read_data);
      t3_check_q <= read_check;
      t3_uncorrectable_q <= uncorrectable;
      t3_corrected_q <= corrected;
    end
  end

  // ---------------------------------------------------------------------
  // T3: tag compare, directory decision, victim classification
  // ---------------------------------------------------------------------

  stored_tag_t t3_tag;
  way_mask_t   t3_valid_ways;
  way_mask_t   t3_free_ways;
  way_mask_t   t3_match;

  assign t3_tag = tag_of(t3_pass_q.line_addr);

  for (genvar w = 0; w < Ways; w++) begin : g_compare
    assign t3_valid_ways[w] = !t3_uncorrectable_q[w] && t3_row_q[w].state != LlcInvalid;
    assign t3_free_ways[w] = !t3_uncorrectable_q[w] && t3_row_q[w].state == LlcInvalid;
    assign t3_match[w] = t3_valid_ways[w] && t3_row_q[w].tag == t3_tag;
  end

  way_mask_t  t3_hit_onehot;
  way_t       t3_hit_way;
  logic       t3_hit;
  entry_t     t3_hit_entry;
  dir_entry_t t3_lookup_entry;

  smn_lowest_one #(
      .N(Ways)
  ) u_hit_pick (
      .in_i    (t3_match),
      .onehot_o(t3_hit_onehot),
      .index_o (t3_hit_way),
      .valid_o (t3_hit)
  );

  logic [EntryW-1:0] t3_hit_bits;

  always_comb begin
    t3_hit_bits = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      t3_hit_bits |= EntryW'(t3_row_q[w]) & {EntryW{t3_hit_onehot[w]}};
    end
  end

  assign t3_hit_entry = entry_t'(t3_hit_bits);

  // A miss shows the decision an empty entry with the requested tag
  always_comb begin
    if (t3_hit) begin
      t3_lookup_entry = to_dir(t3_hit_entry);
    end else begin
      t3_lookup_entry = '0;
      t3_lookup_entry.tag = tag_t'(t3_tag);
    end
  end

  dir_action_t t3_action;

  smn_dir_decide u_decide (
      .opcode_i           (t3_pass_q.opcode),
      .agent_i            (t3_pass_q.agent),
      .cls_i              (t3_pass_q.cls),
      .hit_i              (t3_hit),
      .entry_i            (t3_lookup_entry),
      .set_has_tag_error_i(t3_uncorrectable_q != '0),
      .illegal_i          (t3_pass_q.illegal),
      .action_o           (t3_action)
  );

  // Error event
  smn_tag_error_report u_error_report (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (t3_valid_q),
      .pass_i         (t3_pass_q),
      .uncorrectable_i(t3_uncorrectable_q),
      .corrected_i    (t3_corrected_q),
      .error_event_o  (error_event_o)
  );

  // Victim classification, choice in T4
  rrpv_t     [Ways-1:0] t3_rrpv;
  core_vec_t [Ways-1:0] t3_core_valid;
  class_id_t [Ways-1:0] t3_way_cls;

  for (genvar w = 0; w < Ways; w++) begin : g_classify
    assign t3_rrpv[w] = t3_row_q[w].rrpv;
    assign t3_core_valid[w] = t3_row_q[w].core_valid;
    assign t3_way_cls[w] = t3_row_q[w].cls;
  end

  // Ways whose line may have data to write back if evicted
  way_mask_t t3_wb_ways;

  for (genvar w = 0; w < Ways; w++) begin : g_wb_ways
    assign t3_wb_ways[w] = t3_row_q[w].state == LlcDirty || t3_row_q[w].owner_valid;
  end

  // Slice hash shares, so that T4 rebuilds a way's line without the hash
  slice_id_t [Ways-1:0] t3_tag_share;

  for (genvar w = 0; w < Ways; w++) begin : g_share
    assign t3_tag_share[w] = tag_share(t3_row_q[w].tag);
  end

  logic                 t4_found;
  logic                 t4_victim_park;
  way_t                 t4_victim_way;
  way_mask_t            t4_victim_onehot;
  rrpv_t     [Ways-1:0] t4_new_rrpv;
  logic                 t5_commit;

  smn_victim_sel #(
      .SETS(SETS)
  ) u_victim (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .pass_i      (t3_valid_q),
      .valid_i     (t3_valid_ways),
      .free_i      (t3_free_ways),
      .rrpv_i      (t3_rrpv),
      .core_valid_i(t3_core_valid),
      .way_cls_i   (t3_way_cls),
      .locked_i    (answer_i.way_locked),
      .agent_i     (t3_pass_q.agent),
      .cls_i       (t3_pass_q.cls),
      .stash_i     (t3_pass_q.opcode == OpWriteStash),
      .set_i       (t3_pass_q.set),
      .found_o     (t4_found),
      .park_o      (t4_victim_park),
      .way_o       (t4_victim_way),
      .way_onehot_o(t4_victim_onehot),
      .rrpv_o      (t4_new_rrpv),
      .commit_i    (t5_commit),
      .event_o     (victim_event_o)
  );

  // What the pass will do, apart from the victim choice
  logic t3_lookup;
  logic t3_maint;
  logic t3_flush_way;
  logic t3_scrub;
  logic t3_way_step;
  logic t3_line_park;
  logic t3_way_park;
  logic t3_way_skip;
  logic t3_error;
  logic t3_allocate;

  assign t3_lookup = t3_pass_q.kind == PassLookup;
  assign t3_maint = t3_pass_q.kind == PassMaint;
  assign t3_flush_way = t3_maint && t3_pass_q.maint_kind == MaintFlushWay;
  assign t3_scrub = t3_maint && t3_pass_q.maint_kind == MaintScrub;
  assign t3_way_step = t3_flush_way || t3_scrub;
  assign t3_line_park = (t3_lookup || (t3_maint && !t3_way_step)) && answer_i.line_locked;

  // A flush waits for a locked way, a scrub step skips it
  assign t3_way_park = t3_flush_way && answer_i.way_locked[t3_pass_q.way];
  assign t3_way_skip = t3_scrub && answer_i.way_locked[t3_pass_q.way];
  assign t3_error = t3_lookup && !t3_line_park && t3_action.error;
  assign t3_allocate = t3_lookup && !t3_line_park && !t3_action.error && !t3_hit
      && t3_action.allocate;

  // T3 to T4
  row_t                   t4_row_q;
  row_check_t             t4_check_q;
  way_mask_t              t4_uncorrectable_q;
  way_mask_t              t4_valid_ways_q;
  dir_action_t            t4_action_q;
  logic                   t4_hit_q;
  way_t                   t4_hit_way_q;
  logic                   t4_line_park_q;
  logic                   t4_way_park_q;
  logic                   t4_way_skip_q;
  logic                   t4_error_q;
  logic                   t4_allocate_q;
  holder_t                t4_park_holder_q;
  slice_id_t   [Ways-1:0] t4_tag_share_q;
  slice_id_t              t4_set_share_q;
  way_mask_t              t4_wb_ways_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t4_valid_q <= 1'b0;
    end else begin
      t4_valid_q <= t3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t3_valid_q) begin
      t4_pass_q <= t3_pass_q;
      t4_row_q <= t3_row_q;
      t4_check_q <= t3_check_q;
      t4_uncorrectable_q <= t3_uncorrectable_q;
      t4_valid_ways_q <= t3_valid_ways;
      t4_action_q <= t3_action;
      t4_hit_q <= t3_hit;
      t4_hit_way_q <= t3_hit_way;
      t4_line_park_q <= t3_line_park;
      t4_way_park_q <= t3_way_park;
      t4_way_skip_q <= t3_way_skip;
      t4_error_q <= t3_error;
      t4_allocate_q <= t3_allocate;
      t4_park_holder_q <= answer_i.tail;
      t4_tag_share_q <= t3_tag_share;
      t4_wb_ways_q <= t3_wb_ways;
      t4_set_share_q <= set_share(t3_pass_q.set[SetBits-1:0]);
    end
  end

  // ---------------------------------------------------------------------
  // T4: victim choice, new row, hit data read
  // ---------------------------------------------------------------------

  logic t4_lookup;
  logic t4_complete;
  logic t4_init;
  logic t4_flush_way;
  logic t4_scrub;
  logic t4_way_step;
  logic t4_hit_done;
  logic t4_fill;

  assign t4_lookup = t4_pass_q.kind == PassLookup;
  assign t4_complete = t4_pass_q.kind == PassComplete;
  assign t4_init = t4_pass_q.kind == PassInit;
  assign t4_flush_way = t4_pass_q.kind == PassMaint && t4_pass_q.maint_kind == MaintFlushWay;
  assign t4_scrub = t4_pass_q.kind == PassMaint && t4_pass_q.maint_kind == MaintScrub;
  assign t4_way_step = t4_flush_way || t4_scrub;
  assign t4_hit_done = t4_lookup && t4_hit_q && !t4_line_park_q && !t4_error_q;
  assign t4_fill = t4_allocate_q && t4_found;

  // A flush or scrub step of a valid way that is not locked reports the line
  // in it as a hit, so the lock table locks that line and the way for the step
  logic t4_way_hit;

  assign t4_way_hit = t4_way_step && !t4_way_park_q && !t4_way_skip_q
      && t4_valid_ways_q[t4_pass_q.way];

  // The way whose line the result names: victim, park way or the step's way.
  // The victim comes late in T4 and one-hot, so the ways it selects are read
  // through one-hot muxes rather than by index.
  typedef struct packed {
    entry_t    entry;
    slice_id_t share;
  } way_read_t;

  way_read_t  [Ways-1:0] t4_way_reads;
  way_mask_t             t4_target_onehot;
  way_read_t             t4_target_read;
  line_addr_t            t4_target_line;

  for (genvar w = 0; w < Ways; w++) begin : g_way_read
    assign t4_way_reads[w] = '{entry: t4_row_q[w], share: t4_tag_share_q[w]};
  end

  assign t4_target_onehot = t4_way_step ? way_mask_t'(1) << t4_pass_q.way : t4_victim_onehot;

  smn_onehot_mux #(
      .N(Ways),
      .T(way_read_t)
  ) u_target_read (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .in_i    (t4_way_reads),
      .select_i(t4_valid_q ? t4_target_onehot : '0),
      .out_o   (t4_target_read)
  );

  assign t4_target_line = line_of(
      t4_target_read.entry.tag, t4_pass_q.set[SetBits-1:0], t4_target_read.share ^ t4_set_share_q
  );

  outcome_e t4_outcome;

  always_comb begin
    t4_outcome = OutcomeDone;
    if (t4_line_park_q) begin
      t4_outcome = OutcomePark;
    end else if (t4_way_park_q) begin
      t4_outcome = OutcomeParkWay;
    end else if (t4_error_q) begin
      t4_outcome = OutcomeError;
    end else if (t4_allocate_q && !t4_found) begin
      t4_outcome = OutcomeParkWay;
    end
  end

  // Result way and the entry it held
  way_t      t4_way;
  way_mask_t t4_way_onehot;
  entry_t    t4_old_entry;

  always_comb begin
    if (t4_complete || t4_way_step) begin
      t4_way = t4_pass_q.way;
      t4_way_onehot = way_mask_t'(1) << t4_pass_q.way;
    end else if (t4_hit_q) begin
      t4_way = t4_hit_way_q;
      t4_way_onehot = way_mask_t'(1) << t4_hit_way_q;
    end else begin
      t4_way = t4_victim_way;
      t4_way_onehot = t4_victim_onehot;
    end
  end

  smn_onehot_mux #(
      .N(Ways),
      .T(entry_t)
  ) u_old_entry (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .in_i    (t4_row_q),
      .select_i(t4_valid_q ? t4_way_onehot : '0),
      .out_o   (t4_old_entry)
  );

  // New row
  row_t  t4_new_row;
  rrpv_t t4_hit_rrpv;

  // Only CleanShared and CleanInvalid hits keep their RRPV
  assign t4_hit_rrpv = t4_pass_q.opcode inside {OpCleanShared, OpCleanInvalid} ?
      t4_row_q[t4_hit_way_q].rrpv : '0;

  always_comb begin
    t4_new_row = t4_row_q;

    if (t4_init) begin
      t4_new_row = '0;

    end else if (t4_complete && !t4_uncorrectable_q[t4_pass_q.way]) begin
      t4_new_row[t4_pass_q.way].state = t4_pass_q.update.state;
      t4_new_row[t4_pass_q.way].core_valid = t4_pass_q.update.core_valid;
      t4_new_row[t4_pass_q.way].owner_valid = t4_pass_q.update.owner_valid;
      t4_new_row[t4_pass_q.way].owner = t4_pass_q.update.owner;

    end else if (t4_hit_done) begin
      if (t4_action_q.write_way) begin
        t4_new_row[t4_hit_way_q] =
            from_dir(t4_action_q.new_entry, t4_row_q[t4_hit_way_q].tag, t4_hit_rrpv);
      end else begin
        t4_new_row[t4_hit_way_q].rrpv = t4_hit_rrpv;
      end

    end
  end

  // The fill itself is merged into the row in T5, once it is known to commit
  entry_t t4_fill_entry;

  assign t4_fill_entry = from_dir(t4_action_q.new_entry, tag_of(t4_pass_q.line_addr), '0);

  // A victim whose data may come back needs a writeback entry
  logic   t4_victim_valid;
  entry_t t4_victim_entry;
  logic   t4_needs_wb;

  smn_onehot_mux #(
      .N(Ways),
      .T(entry_t)
  ) u_victim_entry (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .in_i    (t4_row_q),
      .select_i(t4_valid_q ? t4_victim_onehot : '0),
      .out_o   (t4_victim_entry)
  );

  assign t4_victim_valid = t4_fill && |(t4_valid_ways_q & t4_victim_onehot);
  assign t4_needs_wb = t4_victim_valid && |(t4_wb_ways_q & t4_victim_onehot);

  // Hit data read, final at T4 because a hit never replays
  assign data_read_valid_o = t4_valid_q && t4_hit_done && t4_action_q.read_array;

  always_comb begin
    data_read_o = '0;
    data_read_o.set = t4_pass_q.set;
    data_read_o.way = t4_hit_way_q;
    data_read_o.dest = DestResponse;
    data_read_o.tracker = t4_pass_q.tracker;
    data_read_o.header.agent = t4_pass_q.agent;
    data_read_o.header.txn_id = t4_pass_q.txn_id;
    data_read_o.header.handle.snoop = 1'b0;
    data_read_o.header.handle.tracker = t4_pass_q.tracker;
    data_read_o.header.state = t4_action_q.grant;
    data_read_o.header.stash = 1'b0;
  end

  // Row and fill encoded here; a way that could not be corrected keeps the
  // check bits it was read with
  row_check_t t4_check;

  assign encode_data[Ways] = EntryW'(t4_fill_entry);
  assign encode_data[Ways-1:0] = data_row_t'(t4_new_row);

  for (genvar w = 0; w < Ways; w++) begin : g_check
    assign t4_check[w] = (t4_uncorrectable_q[w] && !t4_init) ? t4_check_q[w] : encode_check[w];
  end

  // T4 to T5
  row_t                    t5_row_q;
  row_check_t              t5_check_q;
  logic       [CheckW-1:0] t5_fill_check_q;
  way_mask_t               t5_raw_q;
  rrpv_t      [  Ways-1:0] t5_aged_rrpv_q;
  way_mask_t               t5_fill_way_q;
  entry_t                  t5_fill_entry_q;
  logic                    t5_fill_q;
  logic                    t5_needs_wb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t5_valid_q <= 1'b0;
      t5_fill_q <= 1'b0;
      t5_needs_wb_q <= 1'b0;
    end else begin
      t5_valid_q <= t4_valid_q;
      t5_fill_q <= t4_valid_q && t4_fill;
      t5_needs_wb_q <= t4_valid_q && t4_needs_wb;
    end
  end

  lookup_result_t t4_result;

  always_comb begin
    t4_result = '0;
    t4_result.valid = 1'b1;
    t4_result.kind = t4_pass_q.kind;
    t4_result.tracker = t4_pass_q.tracker;
    t4_result.opcode = t4_pass_q.opcode;
    t4_result.line_addr = t4_way_step ? t4_target_line : t4_pass_q.line_addr;
    t4_result.set = t4_pass_q.set;
    t4_result.agent = t4_pass_q.agent;
    t4_result.cls = t4_pass_q.cls;
    t4_result.outcome = t4_outcome;
    t4_result.hit = t4_hit_q && (t4_lookup || (t4_pass_q.kind == PassMaint && !t4_way_step)) ||
        t4_way_hit;
    t4_result.way = t4_way;
    t4_result.old_entry = to_dir(t4_old_entry);
    t4_result.action = (t4_lookup && !t4_line_park_q) ? t4_action_q : '0;
    t4_result.victim_valid = t4_victim_valid;
    t4_result.victim_line = t4_target_line;
    t4_result.victim_entry = to_dir(t4_victim_entry);
    t4_result.park_holder = t4_park_holder_q;
    t4_result.park_line = t4_line_park_q ? t4_pass_q.line_addr : t4_target_line;
  end

  always_ff @(posedge clk_i) begin
    if (t4_valid_q) begin
      t5_row_q <= t4_new_row;
      t5_check_q <= t4_check;
      t5_fill_check_q <= encode_check[Ways];
      t5_raw_q <= t4_init ? '0 : t4_uncorrectable_q;
      t5_aged_rrpv_q <= t4_new_rrpv;
      t5_fill_way_q <= t4_fill ? t4_victim_onehot : '0;
      t5_fill_entry_q <= t4_fill_entry;
      t5_result_q <= t4_result;
    end
  end

  // ---------------------------------------------------------------------
  // T5: writeback entry, row write, result
  // ---------------------------------------------------------------------

  smn_tag_write #(
      .entry_t(entry_t),
      .CHECK_W(CheckW)
  ) u_write (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .inject_i        (inject_i),
      .valid_i         (t5_valid_q),
      .fill_i          (t5_fill_q),
      .needs_wb_i      (t5_needs_wb_q),
      .row_i           (t5_row_q),
      .check_i         (t5_check_q),
      .fill_check_i    (t5_fill_check_q),
      .raw_i           (t5_raw_q),
      .aged_rrpv_i     (t5_aged_rrpv_q),
      .fill_way_i      (t5_fill_way_q),
      .fill_entry_i    (t5_fill_entry_q),
      .result_i        (t5_result_q),
      .commit_o        (t5_commit),
      .write_data_o    (write_data),
      .write_check_o   (write_check),
      .write_delta_o   (write_delta),
      .write_flip_o    (write_flip),
      .wb_free_i       (wb_free_i),
      .wb_alloc_id_i   (wb_alloc_id_i),
      .wb_alloc_valid_o(wb_alloc_valid_o),
      .wb_alloc_o      (wb_alloc_o),
      .lock_result_o   (lock_result_o),
      .replay_i        (replay_i),
      .result_o        (result_o)
  );

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------

  `SMN_ASSERT_INIT(
      TagFits,
      TagW <= TagMaxW && SETS >= 128 && 2 ** SetBits == SETS && SetBits <= SetMaxW && NUM_SLICES <= MaxSlices && TRACKERS <= 2 ** TrackerIdW)
  `SMN_ASSERT_INIT(CodeWidthAsInjected, CodeW == tag_code_width(NUM_SLICES, SETS))
  `SMN_ASSERT_KNOWN(PassValidKnown, pass_valid_i)
  `SMN_ASSERT(MarkedPassRefused,
              t4_valid_q && t4_lookup && t4_pass_q.illegal && !t4_line_park_q |-> t4_error_q)
  `SMN_ASSERT_VALID_KNOWN(PassKnown, pass_valid_i, pass_i)
  `SMN_ASSERT(TrackerInRange, pass_valid_i |-> 32'(pass_i.tracker) < TRACKERS)
  `SMN_ASSERT(
      LookupSetMatchesLine,
      pass_valid_i && pass_i.kind == PassLookup |-> pass_i.set[SetBits-1:0] == pass_i.line_addr[SliceBits+:SetBits])
  `SMN_ASSERT(
      OneSetInFlight,
      pass_valid_i |-> !(t2_valid_q && t2_pass_q.set == pass_i.set) && !(t3_valid_q && t3_pass_q.set == pass_i.set) && !(t4_valid_q && t4_pass_q.set == pass_i.set) && !(t5_valid_q && t5_result_q.set == pass_i.set))
  `SMN_ASSERT(OneHit, t3_valid_q |-> $onehot0(t3_match))
  `SMN_ASSERT(AllocateHasWay, t4_valid_q && t4_allocate_q |-> t4_found || t4_victim_park)
  `SMN_ASSERT(FillNotUncorrectable, t4_valid_q && t4_fill |-> !t4_uncorrectable_q[t4_victim_way])
  `SMN_ASSERT(FillConsistent, t4_valid_q && t4_fill |-> owner_consistent(t4_fill_entry))
  `SMN_ASSERT(WrittenEntryConsistent, t4_valid_q && t4_hit_done && owner_consistent(
                                      t4_row_q[t4_way]) |-> owner_consistent(t4_new_row[t4_way]))
  `SMN_ASSERT(ReadOnlyOnHit, data_read_valid_o |-> t4_hit_q && !t4_allocate_q)
  `SMN_ASSERT_VALID_KNOWN(ReadKnown, data_read_valid_o, data_read_o)
  `SMN_ASSERT_KNOWN(EventsKnown, {error_event_o.valid, victim_event_o.valid, wb_alloc_valid_o,
                                  data_read_valid_o, query_valid_o, init_done_o})
  `SMN_ASSERT(ScrubNeverWaits, t4_valid_q && t4_scrub |-> t4_outcome == OutcomeDone)
  `SMN_COVER(ScrubHit, t4_valid_q && t4_scrub && t4_way_hit)
  `SMN_COVER(ScrubSkipsLocked,
             t4_valid_q && t4_scrub && t4_way_skip_q && t4_valid_ways_q[t4_pass_q.way])

endmodule
