// Error log and corrected-error counts
//
// Slice error events and the router's dropped beats are registered on
// entry. The log keeps the first uncorrectable, memory, protocol or timeout
// error with the fields its kind defines, and further errors only set the
// overflow flag until software clears the log. Corrected tag and data
// errors, and the errors that were not logged, are counted over all slices
// in two stages, a sum over the slices and then a saturating add.

`include "smn_assert.svh"

module smn_monitor_errors
  import smn_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    localparam int unsigned SliceIdxW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1,
    localparam int unsigned IncW = $clog2(NUM_SLICES + 1),
    localparam int unsigned DropIncW = $clog2(NUM_SLICES * 16 + (1 << RouteDropW) + 1)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input error_event_t [NUM_SLICES-1:0] error_event_i,
    input route_error_t                  route_error_i,

    // Software access
    input logic        clear_i,
    input logic        tag_count_write_i,
    input logic        data_count_write_i,
    input logic        drop_count_write_i,
    input logic [31:0] count_value_i,

    // Log and counts
    output logic               valid_o,
    output logic               overflow_o,
    output error_kind_e        kind_o,
    output slice_id_t          slice_o,
    output logic        [10:0] set_o,
    output way_t               way_o,
    output logic               beat_o,
    output agent_id_t          agent_o,
    output opcode_e            opcode_o,
    output line_addr_t         line_addr_o,
    output logic        [31:0] tag_count_o,
    output logic        [31:0] data_count_o,
    output logic        [31:0] drop_count_o
);

  // Input registers
  error_event_t [NUM_SLICES-1:0] event_q;
  route_error_t route_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      route_q <= '0;
    end else begin
      event_q <= error_event_i;
      route_q <= route_error_i;
    end
  end

  // Kinds that are logged, and the fields each one keeps
  function automatic logic loggable(error_kind_e kind);
    return kind inside {EvTagUncorr, EvDataUncorr, EvAxiRead, EvAxiWrite, EvProtocol, EvTimeout};
  endfunction

  logic [NUM_SLICES-1:0] log_request;
  logic [NUM_SLICES-1:0] log_onehot;
  logic [SliceIdxW-1:0] log_index;
  logic slice_any;
  logic log_any;
  logic log_several;
  error_event_t chosen;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_request
    assign log_request[s] = event_q[s].valid && loggable(event_q[s].kind);
  end

  smn_lowest_one #(
      .N(NUM_SLICES)
  ) u_pick (
      .in_i    (log_request),
      .onehot_o(log_onehot),
      .index_o (log_index),
      .valid_o (slice_any)
  );

  // A dropped beat names a slice the build does not have, so it ranks
  // after every slice
  assign log_any = slice_any || route_q.valid;
  assign log_several = ((log_request & ~log_onehot) != '0) || (slice_any && route_q.valid)
      || (route_q.others != '0);

  always_comb begin
    chosen = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      chosen |= log_onehot[s] ? event_q[s] : '0;
    end
  end

  logic valid_q, overflow_q;
  error_kind_e kind_q;
  slice_id_t slice_q;
  logic [10:0] set_q;
  way_t way_q;
  logic beat_q;
  agent_id_t agent_q;
  opcode_e opcode_q;
  line_addr_t line_addr_q;
  logic capture;

  // A clear and a new error in one cycle leave the new error logged
  assign capture = log_any && (!valid_q || clear_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      overflow_q <= 1'b0;
      kind_q <= EvNone;
      slice_q <= '0;
      set_q <= '0;
      way_q <= '0;
      beat_q <= 1'b0;
      agent_q <= '0;
      opcode_q <= OpReadShared;
      line_addr_q <= '0;
    end else begin
      if (clear_i) begin
        valid_q <= 1'b0;
        overflow_q <= 1'b0;
      end
      if (capture && !slice_any) begin
        valid_q <= 1'b1;
        overflow_q <= log_several;
        kind_q <= EvProtocol;
        slice_q <= route_q.slice;
        set_q <= '0;
        way_q <= '0;
        beat_q <= 1'b0;
        agent_q <= route_q.agent;
        opcode_q <= OpReadShared;
        line_addr_q <= '0;
      end else if (capture) begin
        valid_q <= 1'b1;
        overflow_q <= log_several;
        kind_q <= chosen.kind;
        slice_q <= slice_id_t'(log_index);
        set_q <= '0;
        way_q <= '0;
        beat_q <= 1'b0;
        agent_q <= '0;
        opcode_q <= OpReadShared;
        line_addr_q <= '0;
        case (chosen.kind)
          EvTagUncorr: begin
            set_q <= chosen.set;
            way_q <= chosen.way;
          end
          EvDataUncorr: begin
            set_q  <= chosen.set;
            way_q  <= chosen.way;
            beat_q <= chosen.beat;
          end
          EvAxiRead, EvAxiWrite: begin
            line_addr_q <= chosen.line_addr;
          end
          default: begin
            agent_q <= chosen.agent;
            opcode_q <= chosen.opcode;
            line_addr_q <= chosen.line_addr;
          end
        endcase
      end else if (log_any && !clear_i) begin
        overflow_q <= 1'b1;
      end
    end
  end

  assign valid_o = valid_q;
  assign overflow_o = overflow_q;
  assign kind_o = kind_q;
  assign slice_o = slice_q;
  assign set_o = set_q;
  assign way_o = way_q;
  assign beat_o = beat_q;
  assign agent_o = agent_q;
  assign opcode_o = opcode_q;
  assign line_addr_o = line_addr_q;

  // Corrected counts
  logic [IncW-1:0] tag_inc, data_inc;
  logic [IncW-1:0] tag_inc_q, data_inc_q;
  logic [31:0] tag_count_q, data_count_q;

  always_comb begin
    tag_inc  = '0;
    data_inc = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      tag_inc += IncW'(event_q[s].valid && event_q[s].kind == EvTagCorrected);
      data_inc += IncW'(event_q[s].valid && event_q[s].kind == EvDataCorrected);
    end
  end

  function automatic logic [31:0] saturating_add(logic [31:0] count, logic [DropIncW-1:0] inc);
    logic [32:0] sum;
    sum = {1'b0, count} + 33'(inc);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  // Events not logged: the ones the log turns away and the ones the slices
  // could not pass on, of any kind, and the router's drops
  logic [DropIncW-1:0] drop_inc, drop_inc_q;
  logic [31:0] drop_count_q;

  always_comb begin
    drop_inc = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      drop_inc += DropIncW'(event_q[s].dropped) + DropIncW'(log_request[s]);
    end
    drop_inc += DropIncW'(route_q.valid) + DropIncW'(route_q.others);
    drop_inc -= DropIncW'(capture);
  end

  // A write replaces the count, and the increment due in that cycle is lost
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_inc_q <= '0;
      data_inc_q <= '0;
      drop_inc_q <= '0;
      tag_count_q <= '0;
      data_count_q <= '0;
      drop_count_q <= '0;
    end else begin
      tag_inc_q <= tag_inc;
      data_inc_q <= data_inc;
      drop_inc_q <= drop_inc;
      tag_count_q <= tag_count_write_i ? count_value_i : saturating_add(
          tag_count_q, DropIncW'(tag_inc_q)
      );
      data_count_q <= data_count_write_i ? count_value_i : saturating_add(
          data_count_q, DropIncW'(data_inc_q)
      );
      drop_count_q <= drop_count_write_i ? count_value_i : saturating_add(drop_count_q, drop_inc_q);
    end
  end

  assign tag_count_o  = tag_count_q;
  assign data_count_o = data_count_q;
  assign drop_count_o = drop_count_q;

  // Checks
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_check
    `SMN_ASSERT_KNOWN(EventValidKnown, error_event_i[s].valid)
    `SMN_ASSERT_KNOWN(DroppedKnown, error_event_i[s].dropped)
    `SMN_ASSERT_VALID_KNOWN(EventKnown, error_event_i[s].valid, error_event_i[s])
    `SMN_ASSERT(EventKindDefined,
                error_event_i[s].valid |-> error_event_i[s].kind inside
                    {EvTagCorrected, EvTagUncorr, EvDataCorrected, EvDataUncorr, EvAxiRead,
                     EvAxiWrite, EvProtocol, EvTimeout})
  end

  `SMN_ASSERT_KNOWN(RouteCountKnown, {route_error_i.valid, route_error_i.others})
  `SMN_ASSERT_VALID_KNOWN(RouteKnown, route_error_i.valid, route_error_i)
  `SMN_ASSERT(RouteOthersNeedValid, route_error_i.others != '0 |-> route_error_i.valid)
  `SMN_ASSERT(LogKeepsFirst, valid_q && !clear_i |=> $stable(kind_q) && $stable(line_addr_q))
  `SMN_ASSERT(OverflowNeedsValid, overflow_q |-> valid_q)

endmodule
