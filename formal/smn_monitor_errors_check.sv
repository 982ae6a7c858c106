// Error log checker for smn_monitor_errors, used by the proof and bound into simulation

// We keep our own copy of the events one cycle after the port, as the log sees them, and from
// it the error the log must take, the overflow flag and the three counts. The counts are only
// compared until software first writes them.
module smn_monitor_errors_check
  import smn_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input error_event_t [NUM_SLICES-1:0] error_event_i,
    input route_error_t                  route_error_i,
    input logic                          clear_i,
    input logic                          tag_count_write_i,
    input logic                          data_count_write_i,
    input logic                          drop_count_write_i,
    input logic                          valid_o,
    input logic                          overflow_o,
    input error_kind_e                   kind_o,
    input slice_id_t                     slice_o,
    input logic         [          10:0] set_o,
    input way_t                          way_o,
    input logic                          beat_o,
    input agent_id_t                     agent_o,
    input opcode_e                       opcode_o,
    input line_addr_t                    line_addr_o,
    input logic         [          31:0] tag_count_o,
    input logic         [          31:0] data_count_o,
    input logic         [          31:0] drop_count_o
);

  typedef struct packed {
    error_kind_e kind;
    slice_id_t   slice;
    logic [10:0] set;
    way_t        way;
    logic        beat;
    agent_id_t   agent;
    opcode_e     opcode;
    line_addr_t  line_addr;
  } entry_t;

  function automatic logic [31:0] saturate(logic [32:0] sum);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  // Events as the log sees them
  error_event_t [NUM_SLICES-1:0] seen_q;
  route_error_t route_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      route_seen_q <= '0;
    end else begin
      seen_q <= error_event_i;
      route_seen_q <= route_error_i;
    end
  end

`ifdef FORMAL
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_kind
    KindDefined :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        !error_event_i[s].valid || (error_event_i[s].kind != EvNone
        && error_event_i[s].kind <= EvTimeout));
  end

  // The router names a first drop whenever it counts others
  RouteOthersWithFirst :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      route_error_i.others == '0 || route_error_i.valid);
`endif

  // The error to log: the lowest slice with a loggable event, and the
  // router's first drop after every slice
  logic any, several, capture;
  entry_t expected;
  logic [6:0] loggable_count;
  logic [5:0] tag_corrected, data_corrected;
  logic [8:0] dropped;

  always_comb begin
    any = 1'b0;
    several = 1'b0;
    expected = '0;
    loggable_count = '0;
    tag_corrected = '0;
    data_corrected = '0;
    dropped = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      dropped += 9'(seen_q[s].dropped);
      if (seen_q[s].valid) begin
        tag_corrected += 6'(seen_q[s].kind == EvTagCorrected);
        data_corrected += 6'(seen_q[s].kind == EvDataCorrected);
        if (seen_q[s].kind != EvTagCorrected && seen_q[s].kind != EvDataCorrected) begin
          loggable_count += 1'b1;
          several = several || any;
          if (!any) begin
            expected.kind  = seen_q[s].kind;
            expected.slice = slice_id_t'(s);
            case (seen_q[s].kind)
              EvTagUncorr: begin
                expected.set = seen_q[s].set;
                expected.way = seen_q[s].way;
              end
              EvDataUncorr: begin
                expected.set  = seen_q[s].set;
                expected.way  = seen_q[s].way;
                expected.beat = seen_q[s].beat;
              end
              EvAxiRead, EvAxiWrite: expected.line_addr = seen_q[s].line_addr;
              default: begin
                expected.agent = seen_q[s].agent;
                expected.opcode = seen_q[s].opcode;
                expected.line_addr = seen_q[s].line_addr;
              end
            endcase
          end
          any = 1'b1;
        end
      end
    end
    if (route_seen_q.valid) begin
      loggable_count += 7'(route_seen_q.others) + 1'b1;
      several = several || any || route_seen_q.others != '0;
      if (!any) begin
        expected.kind  = EvProtocol;
        expected.slice = route_seen_q.slice;
        expected.agent = route_seen_q.agent;
      end
      any = 1'b1;
    end
    capture = any && (!valid_o || clear_i);
  end

  // What the log must show one cycle later
  entry_t logged, expected_q, held_q;
  logic captured_q, kept_q, valid_expected_q, overflow_expected_q;

  assign logged = '{
          kind: kind_o,
          slice: slice_o,
          set: set_o,
          way: way_o,
          beat: beat_o,
          agent: agent_o,
          opcode: opcode_o,
          line_addr: line_addr_o
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
      held_q <= '0;
      captured_q <= 1'b0;
      kept_q <= 1'b0;
      valid_expected_q <= 1'b0;
      overflow_expected_q <= 1'b0;
    end else begin
      expected_q <= expected;
      held_q <= logged;
      captured_q <= capture;
      kept_q <= valid_o && !clear_i;
      valid_expected_q <= capture || (valid_o && !clear_i);
      overflow_expected_q <= capture ? several : !clear_i && (overflow_o || any);
    end
  end

  LogTakesLowest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !captured_q || logged == expected_q);
  LogKeepsFirst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !kept_q || logged == held_q);
  ValidRule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == valid_expected_q);
  OverflowRule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overflow_o == overflow_expected_q);

  // Counts two cycles behind the events as the log sees them; nothing is lost or counted twice
  logic [31:0] tag_total_q, data_total_q, drop_total_q;
  logic [31:0] tag_due_q, data_due_q, drop_due_q;
  logic tag_written_q, data_written_q, drop_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_total_q <= '0;
      data_total_q <= '0;
      drop_total_q <= '0;
      tag_due_q <= '0;
      data_due_q <= '0;
      drop_due_q <= '0;
      tag_written_q <= 1'b0;
      data_written_q <= 1'b0;
      drop_written_q <= 1'b0;
    end else begin
      tag_total_q <= saturate(33'(tag_total_q) + 33'(tag_corrected));
      data_total_q <= saturate(33'(data_total_q) + 33'(data_corrected));
      drop_total_q <= saturate(
          33'(drop_total_q) + 33'(dropped) + 33'(loggable_count) - 33'(capture)
      );
      tag_due_q <= tag_total_q;
      data_due_q <= data_total_q;
      drop_due_q <= drop_total_q;
      tag_written_q <= tag_written_q || tag_count_write_i;
      data_written_q <= data_written_q || data_count_write_i;
      drop_written_q <= drop_written_q || drop_count_write_i;
    end
  end

  TagCountExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_written_q || tag_count_o == tag_due_q);
  DataCountExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_written_q || data_count_o == data_due_q);
  DropCountExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop_written_q || drop_count_o == drop_due_q);

`ifdef FORMAL
  // The proof must reach a clear that meets new errors from two slices while the log is full,
  // an entry kept while another error is dropped, counts that have moved before any write, and
  // a router drop logged beside others
  ClearMeetsTwo :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && overflow_o && clear_i && several && !drop_written_q);
  KeptWhileDropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) kept_q && overflow_o && drop_due_q > 1);
  CountsMoved :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      !tag_written_q && !data_written_q && tag_due_q > 1 && data_due_q > 1);
  RouteDropLogged :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      captured_q && kind_o == EvProtocol && 32'(slice_o) >= NUM_SLICES && overflow_o);
`endif

endmodule

`ifndef FORMAL
bind smn_monitor_errors smn_monitor_errors_check #(
    .NUM_SLICES(NUM_SLICES)
) u_errors_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .error_event_i     (error_event_i),
    .route_error_i     (route_error_i),
    .clear_i           (clear_i),
    .tag_count_write_i (tag_count_write_i),
    .data_count_write_i(data_count_write_i),
    .drop_count_write_i(drop_count_write_i),
    .valid_o           (valid_o),
    .overflow_o        (overflow_o),
    .kind_o            (kind_o),
    .slice_o           (slice_o),
    .set_o             (set_o),
    .way_o             (way_o),
    .beat_o            (beat_o),
    .agent_o           (agent_o),
    .opcode_o          (opcode_o),
    .line_addr_o       (line_addr_o),
    .tag_count_o       (tag_count_o),
    .data_count_o      (data_count_o),
    .drop_count_o      (drop_count_o)
);
`endif
