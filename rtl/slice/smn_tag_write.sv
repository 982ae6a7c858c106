// T5 of the tag pipe: row write, writeback entry and result
//
// A fill with a victim whose data may come back needs a free writeback entry.
// Without one the fill is dropped and the pass replays, otherwise we merge the
// fill and the aged RRPVs into the row read in T4. The check bits encoded in
// T4 are corrected in the ECC stage for the RRPV changes made since. An armed
// tag error inverts the chosen bits of the first valid way of the next row
// written.

`include "smn_assert.svh"

module smn_tag_write
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter  type         entry_t = logic,
    parameter  int unsigned CHECK_W = 8,
    localparam int unsigned EntryW  = $bits(entry_t),
    localparam int unsigned CodeW   = EntryW + CHECK_W
) (
    input logic          clk_i,
    input logic          rst_ni,
    // The word and beat of an injection are for the data array
    /* verilator lint_off UNUSEDSIGNAL */
    input slice_inject_t inject_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // T5 registers
    input logic                                      valid_i,
    input logic                                      fill_i,
    input logic                                      needs_wb_i,
    input entry_t         [   Ways-1:0]              row_i,
    input logic           [   Ways-1:0][CHECK_W-1:0] check_i,
    input logic           [CHECK_W-1:0]              fill_check_i,
    input way_mask_t                                 raw_i,
    input rrpv_t          [   Ways-1:0]              aged_rrpv_i,
    input way_mask_t                                 fill_way_i,
    input entry_t                                    fill_entry_i,
    input lookup_result_t                            result_i,

    output logic commit_o,

    // To the ECC stage
    output logic [Ways-1:0][ EntryW-1:0] write_data_o,
    output logic [Ways-1:0][CHECK_W-1:0] write_check_o,
    output logic [Ways-1:0][        1:0] write_delta_o,
    output logic [Ways-1:0][  CodeW-1:0] write_flip_o,

    // Writeback entry and result
    input  logic           wb_free_i,
    input  wb_id_t         wb_alloc_id_i,
    output logic           wb_alloc_valid_o,
    output wb_alloc_t      wb_alloc_o,
    output lookup_result_t lock_result_o,
    input  logic           replay_i,
    output lookup_result_t result_o
);

  typedef entry_t [Ways-1:0] row_t;

  // With no free writeback entry the fill is dropped and the pass replays
  logic wb_replay;
  logic take_wb;
  logic commit;

  assign wb_replay = valid_i && needs_wb_i && !wb_free_i;
  assign take_wb = valid_i && needs_wb_i && wb_free_i;
  assign commit = valid_i && fill_i && !wb_replay;
  assign commit_o = commit;

  // Fill and aging, unless the pass replays
  row_t write_row;

  always_comb begin
    write_row = row_i;
    if (commit) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        if (fill_way_i[w]) begin
          write_row[w] = fill_entry_i;
        end
        write_row[w].rrpv = aged_rrpv_i[w];
      end
    end
  end

  // Error injection
  inject_kind_e             inject_q;
  logic         [CodeW-1:0] inject_flip_q;
  logic         [CodeW-1:0] inject_flip;
  way_mask_t                inject_candidates;
  way_mask_t                inject_onehot;
  way_t                     inject_way;
  logic                     inject_found;
  logic                     inject_now;
  logic                     inject_tag_arm;

  for (genvar w = 0; w < Ways; w++) begin : g_inject
    assign inject_candidates[w] = !raw_i[w] && write_row[w].state != LlcInvalid;
  end

  smn_lowest_one #(
      .N(Ways)
  ) u_inject_pick (
      .in_i    (inject_candidates),
      .onehot_o(inject_onehot),
      .index_o (inject_way),
      .valid_o (inject_found)
  );

  assign inject_now = valid_i && inject_found
      && (inject_q == InjectTagSingle || inject_q == InjectTagDouble);

  always_comb begin
    write_flip_o = '0;
    if (inject_now) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        write_flip_o[w] = inject_onehot[w] ? inject_flip_q : '0;
      end
    end
  end

  assign inject_tag_arm = inject_i.arm
      && (inject_i.kind == InjectTagSingle || inject_i.kind == InjectTagDouble);

  // The bits are decoded at the arm, so the row write only selects a stored mask
  assign inject_flip = CodeW'(inject_flip_mask(
      CodeW, inject_i.bit_index, inject_i.kind == InjectTagDouble
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_q <= InjectNone;
      inject_flip_q <= '0;
    end else if (inject_tag_arm) begin
      inject_q <= inject_i.kind;
      inject_flip_q <= inject_flip;
    end else if (inject_now) begin
      inject_q <= InjectNone;
    end
  end

  // Check bits and their RRPV correction
  assign write_data_o = write_row;

  for (genvar w = 0; w < Ways; w++) begin : g_write
    logic filled;
    assign filled = commit && fill_way_i[w];
    assign write_check_o[w] = filled ? fill_check_i : check_i[w];
    assign write_delta_o[w] = write_row[w].rrpv ^ (filled ? rrpv_t'(0) : row_i[w].rrpv);
  end

  // Result
  always_comb begin
    lock_result_o = result_i;
    lock_result_o.valid = valid_i;
    if (wb_replay) begin
      lock_result_o.outcome = OutcomeReplay;
      lock_result_o.victim_valid = 1'b0;
    end
    lock_result_o.victim_wb = take_wb;
    lock_result_o.victim_wb_id = wb_alloc_id_i;
  end

  always_comb begin
    result_o = lock_result_o;
    if (replay_i) begin
      result_o.outcome = OutcomeReplay;
    end
  end

  assign wb_alloc_valid_o = take_wb;

  always_comb begin
    wb_alloc_o = '0;
    wb_alloc_o.wb_id = wb_alloc_id_i;
    wb_alloc_o.line_addr = result_i.victim_line;
    wb_alloc_o.notify = 1'b0;
    wb_alloc_o.tracker = result_i.tracker;
  end

  // Assertions
  `SMN_ASSERT(InjectPickAgrees, !valid_i || !inject_found || inject_onehot[inject_way])
  `SMN_ASSERT(InjectBitInWord, inject_tag_arm |-> 32'(inject_i.bit_index) < CodeW)
  `SMN_ASSERT(InjectOneBit, inject_q == InjectTagSingle |-> $onehot(inject_flip_q))
  `SMN_ASSERT(InjectTwoBits, inject_q == InjectTagDouble |-> $countones(inject_flip_q) == 2)
  `SMN_ASSERT(RawUnchanged,
              valid_i |-> (raw_i & ~fill_way_i) == raw_i && (raw_i & fill_way_i) == '0)
  `SMN_ASSERT(WbOnlyWhenFree, wb_alloc_valid_o |-> wb_free_i)
  `SMN_ASSERT(
      ReplayOnlyParks,
      replay_i |-> valid_i && (lock_result_o.outcome == OutcomePark || lock_result_o.outcome == OutcomeParkWay))
  `SMN_ASSERT(CommitOnlyDone, commit |-> lock_result_o.outcome == OutcomeDone)
  `SMN_ASSERT_KNOWN(ResultValidKnown, result_o.valid)
  `SMN_ASSERT_VALID_KNOWN(ResultKnown, result_o.valid, {
                          result_o.outcome, result_o.kind, result_o.tracker, result_o.hit,
                          result_o.way})
  `SMN_ASSERT_VALID_KNOWN(WbAllocKnown, wb_alloc_valid_o, wb_alloc_o)

  `SMN_COVER(Fill, commit)
  `SMN_COVER(WbReplay, wb_replay)
  `SMN_COVER(LockReplay, replay_i)
  `SMN_COVER(ParkWay, lock_result_o.valid && lock_result_o.outcome == OutcomeParkWay)
  `SMN_COVER(Injected, inject_now)

endmodule
