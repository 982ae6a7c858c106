// Whole-table invariants of the lock table, for simulation
//
// Every cycle we walk each line's chain from its head and each way queue from
// its holder. Every link must point at a live holder of the same line, no
// holder may have two predecessors, every locked line has exactly one head and
// one chain through all its holders, and a tracker is parked exactly when
// something is queued ahead of it.

`include "smn_assert.svh"

module smn_lock_chain_check
  import smn_pkg::*;
  import smn_slice_pkg::*;
  import smn_lock_pkg::*;
#(
    parameter int unsigned SETS = 2048,
    parameter int unsigned TRACKERS = 48,
    localparam int unsigned SetW = unsigned'($clog2(SETS))
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       [ TRACKERS-1:0]           a_valid_i,
    input line_addr_t [ TRACKERS-1:0]           a_line_i,
    input link_t      [ TRACKERS-1:0]           a_next_i,
    input logic       [ TRACKERS-1:0]           b_valid_i,
    input line_addr_t [ TRACKERS-1:0]           b_line_i,
    input link_t      [ TRACKERS-1:0]           b_next_i,
    input logic       [WbEntries-1:0]           wb_valid_i,
    input line_addr_t [WbEntries-1:0]           wb_line_i,
    input link_t      [WbEntries-1:0]           wb_next_i,
    input logic       [ TRACKERS-1:0][SetW-1:0] set_i,
    input way_lock_t  [ TRACKERS-1:0]           way_a_i,
    input way_lock_t  [ TRACKERS-1:0]           way_b_i,
    input logic       [ TRACKERS-1:0]           wait_i,
    input way_t       [ TRACKERS-1:0]           wait_way_i,
    input way_link_t  [ TRACKERS-1:0]           way_next_i,
    input logic       [ TRACKERS-1:0]           parked_i
);

`ifndef SYNTHESIS
  localparam int unsigned Entries = 2 * TRACKERS + WbEntries;

  logic chains_ok;
  logic parked_ok;
  logic queues_ok;

  function automatic int unsigned link_index(holder_t holder, logic in_b);
    if (holder.wb) begin
      return 2 * TRACKERS + 32'(holder.id);
    end
    return in_b ? TRACKERS + 32'(holder.id) : 32'(holder.id);
  endfunction

  always_comb begin
    logic        [Entries-1:0] entry_valid;
    line_addr_t  [Entries-1:0] entry_line;
    link_t       [Entries-1:0] entry_next;
    int unsigned               preds       [Entries];
    int unsigned               members;
    int unsigned               walked;
    int unsigned               reached;
    int unsigned               held;
    int unsigned               at;

    chains_ok = 1'b1;
    parked_ok = 1'b1;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      entry_valid[t] = a_valid_i[t];
      entry_line[t] = a_line_i[t];
      entry_next[t] = a_next_i[t];
      entry_valid[TRACKERS+t] = b_valid_i[t];
      entry_line[TRACKERS+t] = b_line_i[t];
      entry_next[TRACKERS+t] = b_next_i[t];
    end
    for (int unsigned w = 0; w < WbEntries; w++) begin
      entry_valid[2*TRACKERS+w] = wb_valid_i[w];
      entry_line[2*TRACKERS+w]  = wb_line_i[w];
      entry_next[2*TRACKERS+w]  = wb_next_i[w];
    end
    reached = 0;
    held = 0;
    members = 0;
    walked = 0;
    at = 0;
    for (int unsigned e = 0; e < Entries; e++) begin
      preds[e] = 0;
    end

    // Links
    for (int unsigned e = 0; e < Entries; e++) begin
      if (entry_valid[e] && entry_next[e].valid) begin
        at = link_index(entry_next[e].holder, entry_next[e].in_b);
        if (at >= Entries || !entry_valid[at] || entry_line[at] != entry_line[e]) begin
          chains_ok = 1'b0;
        end else begin
          preds[at]++;
        end
      end else if (!entry_valid[e] && entry_next[e].valid) begin
        chains_ok = 1'b0;
      end
    end

    // Walks from each head
    for (int unsigned e = 0; e < Entries; e++) begin
      if (preds[e] > 1) begin
        chains_ok = 1'b0;
      end
      if (entry_valid[e] && preds[e] == 0) begin
        members = 0;
        for (int unsigned f = 0; f < Entries; f++) begin
          if (entry_valid[f] && entry_line[f] == entry_line[e]) begin
            members++;
          end
        end
        walked = 1;
        at = e;
        while (entry_next[at].valid && walked <= members) begin
          at = link_index(entry_next[at].holder, entry_next[at].in_b);
          walked++;
        end
        if (walked != members) begin
          chains_ok = 1'b0;
        end
        reached += walked;
      end
      if (entry_valid[e]) begin
        held++;
      end
    end

    // A loop of holders with no head would be reached by no walk
    if (reached != held) begin
      chains_ok = 1'b0;
    end

    // Way queues: every waiter has exactly one predecessor, a holder of its
    // way or an earlier waiter of it
    queues_ok = 1'b1;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      int unsigned way_preds;
      way_preds = 0;
      for (int unsigned u = 0; u < TRACKERS; u++) begin
        if (way_next_i[u].valid && 32'(way_next_i[u].id) == t) begin
          way_preds++;
          if (32'(way_next_i[u].id) >= TRACKERS || set_i[u] != set_i[t] ||
              !(wait_i[u] && wait_way_i[u] == wait_way_i[t] ||
                way_a_i[u].valid && way_a_i[u].way == wait_way_i[t] ||
                way_b_i[u].valid && way_b_i[u].way == wait_way_i[t])) begin
            queues_ok = 1'b0;
          end
        end
      end
      if (way_preds != 32'(wait_i[t])) begin
        queues_ok = 1'b0;
      end
      if ((preds[t] != 0 || preds[TRACKERS+t] != 0 || wait_i[t]) != parked_i[t]) begin
        parked_ok = 1'b0;
      end
    end
  end

  `SMN_ASSERT(ChainsConsistent, chains_ok)
  `SMN_ASSERT(ParkedExactlyWhenQueued, parked_ok)
  `SMN_ASSERT(WayQueuesConsistent, queues_ok)
  `SMN_ASSERT(WaiterHoldsNoLineB, (wait_i & b_valid_i) == '0)
  `SMN_ASSERT(WaiterIsParked, (wait_i & ~parked_i) == '0)
`endif

endmodule
