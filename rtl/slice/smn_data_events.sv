// Data error events of the three sinks, merged into one a cycle
//
// Each sink that corrected or flagged a beat queues an event, and a round
// robin takes one queue a cycle toward the monitor. A sink starts an
// operation only while its queue has room for the events still on their way.
// An event that finds its queue full anyway is dropped and counted in the
// next event out.

`include "smn_assert.svh"

module smn_data_events
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter  int unsigned EVENT_DEPTH = 8,
    localparam int unsigned Sinks       = 3,
    localparam int unsigned EventCountW = $clog2(EVENT_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Beats leaving the decoders
    input logic       [Sinks-1:0] corrected_i,
    input logic       [Sinks-1:0] uncorrectable_i,
    // Only the place of the beat and its agent are read
    /* verilator lint_off UNUSEDSIGNAL */
    input data_read_t [Sinks-1:0] op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [Sinks-1:0] beat_i,

    output logic         [Sinks-1:0][EventCountW-1:0] event_count_o,
    output error_event_t                              error_event_o
);

  localparam int unsigned ToResponse = 0;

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
      sink_event[sink].kind = uncorrectable_i[sink] ? EvDataUncorr : EvDataCorrected;
      sink_event[sink].set = op_i[sink].set;
      sink_event[sink].way = op_i[sink].way;
      sink_event[sink].beat = beat_i[sink];
      sink_event[sink].agent = (sink == ToResponse) ? op_i[sink].header.agent : '0;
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
        event_stage_valid_q[sink] <= corrected_i[sink] || uncorrectable_i[sink];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    event_stage_q <= sink_event;
  end

  for (genvar sink = 0; sink < Sinks; sink++) begin : g_event
    smn_fifo #(
        .T    (error_event_t),
        .DEPTH(EVENT_DEPTH)
    ) u_event_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (event_push[sink]),
        .data_i (event_stage_q[sink]),
        .full_o (event_full[sink]),
        .pop_i  (event_pop[sink]),
        .data_o (event_head[sink]),
        .empty_o(event_empty[sink]),
        .count_o(event_count_o[sink])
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

  `SMN_ASSERT(EventNoOverflow, (event_push & event_full & ~event_pop) == '0)
  `SMN_ASSERT_KNOWN(ErrorValidKnown, error_event_o.valid)
  `SMN_COVER(EventRefused, |event_refused)

endmodule
