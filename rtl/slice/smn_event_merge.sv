// Merges the error events of the slice's units into one stream, one a cycle.
// Each source gets a short queue and the queues drain round robin. Units have
// no way to hold an event back, so a source whose queue is full drops the new
// event, and the number dropped goes out in the dropped field of the next
// cycle together with the drops the units report themselves.

`include "smn_assert.svh"

module smn_event_merge
  import smn_pkg::*;
#(
    parameter int unsigned SOURCES = 5,
    parameter int unsigned DEPTH   = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  error_event_t [SOURCES-1:0] event_i,
    output error_event_t               event_o,
    output logic                       lost_o
);

  localparam int unsigned SourceW = (SOURCES > 1) ? $clog2(SOURCES) : 1;
  localparam int unsigned DroppedW = $bits(event_o.dropped);
  localparam int unsigned TotalW = DroppedW + SourceW + 1;

  error_event_t [SOURCES-1:0] queued, head;
  logic [SOURCES-1:0] empty, full, pop, push, refused;
  logic [SOURCES-1:0] grant;
  logic [SourceW-1:0] unused_grant_index;
  logic unused_grant_valid;

  // A full queue still takes an event in the cycle its head leaves
  for (genvar source = 0; source < SOURCES; source++) begin : gen_queue
    assign push[source] = event_i[source].valid && (!full[source] || pop[source]);
    assign refused[source] = event_i[source].valid && !push[source];

    always_comb begin
      queued[source] = event_i[source];
      queued[source].dropped = '0;
    end

    smn_fifo #(
        .T    (error_event_t),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (push[source]),
        .data_i (queued[source]),
        .full_o (full[source]),
        .pop_i  (pop[source]),
        .data_o (head[source]),
        .empty_o(empty[source]),
        .count_o()
    );
  end

  smn_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (~empty),
      .advance_i    (1'b1),
      .grant_o      (grant),
      .grant_index_o(unused_grant_index),
      .valid_o      (unused_grant_valid)
  );

  assign pop = grant;

  // Drops of this cycle, ours and the ones the units report
  logic [TotalW-1:0] dropped_total;
  always_comb begin
    dropped_total = '0;
    for (int source = 0; source < SOURCES; source++) begin
      dropped_total += TotalW'(refused[source]) + TotalW'(event_i[source].dropped);
    end
  end

  // Granted head, with the drops of this cycle
  error_event_t granted_event, next_event;

  smn_onehot_mux #(
      .N(SOURCES),
      .T(error_event_t)
  ) u_select (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .in_i    (head),
      .select_i(grant),
      .out_o   (granted_event)
  );

  always_comb begin
    next_event = granted_event;
    next_event.dropped = DroppedW'(dropped_total);
  end

  // Registered output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_o <= '0;
      lost_o  <= 1'b0;
    end else begin
      event_o <= next_event;
      lost_o  <= |refused;
    end
  end

  for (genvar source = 0; source < SOURCES; source++) begin : gen_check
    `SMN_ASSERT_KNOWN(DroppedKnown, event_i[source].dropped)
  end

  // The field must carry every drop of one cycle
  `SMN_ASSERT(DroppedFits, dropped_total < TotalW'(2 ** DroppedW))
  `SMN_ASSERT(MergeOutputValidKnown, !$isunknown(event_o.valid))
  `SMN_COVER(MergeLost, lost_o)

endmodule
