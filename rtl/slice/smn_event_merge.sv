// Merges the error events of the slice's units into one stream, one a cycle.
// Each source gets a short queue and the queues drain round robin. A source
// whose queue is full loses the new event, which is rare enough that we count
// it in lost_o rather than stall units that have no way to hold back.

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

  error_event_t [SOURCES-1:0] head;
  logic [SOURCES-1:0] empty, full, pop, push;
  logic [SOURCES-1:0] grant;
  logic [SourceW-1:0] unused_grant_index;
  logic unused_grant_valid;

  for (genvar source = 0; source < SOURCES; source++) begin : gen_queue
    assign push[source] = event_i[source].valid && !full[source];

    smn_fifo #(
        .T    (error_event_t),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (push[source]),
        .data_i (event_i[source]),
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

  // One-hot select of the granted head
  error_event_t granted_event;
  always_comb begin
    granted_event = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (grant[source]) begin
        granted_event = head[source];
      end
    end
  end

  // Registered output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_o <= '0;
      lost_o  <= 1'b0;
    end else begin
      event_o <= granted_event;
      lost_o  <= |(full & valid_vector(event_i));
    end
  end

  function automatic logic [SOURCES-1:0] valid_vector(error_event_t [SOURCES-1:0] events);
    logic [SOURCES-1:0] valid;
    for (int source = 0; source < SOURCES; source++) begin
      valid[source] = events[source].valid;
    end
    return valid;
  endfunction

  `SMN_ASSERT(MergeOutputValidKnown, !$isunknown(event_o.valid))
  `SMN_COVER(MergeLost, lost_o)

endmodule
