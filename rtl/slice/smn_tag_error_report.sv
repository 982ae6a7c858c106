// One tag error event a pass, registered out of T3
//
// We report the lowest uncorrectable way, or else the lowest corrected one,
// for every pass but the reset walk. A pass that corrects several ways still
// rewrites all of them but reports only one.

`include "smn_assert.svh"

module smn_tag_error_report
  import smn_pkg::*;
  import smn_slice_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic valid_i,
    // Only the fields that the event carries are read
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_t pass_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input way_mask_t uncorrectable_i,
    input way_mask_t corrected_i,

    output error_event_t error_event_o
);

  way_mask_t error_ways;
  way_mask_t error_onehot;
  way_t      error_way;
  logic      error_found;
  logic      report_errors;

  assign report_errors = valid_i && pass_i.kind != PassInit;
  assign error_ways = (uncorrectable_i != '0) ? uncorrectable_i : corrected_i;

  smn_lowest_one #(
      .N(Ways)
  ) u_error_pick (
      .in_i    (error_ways),
      .onehot_o(error_onehot),
      .index_o (error_way),
      .valid_o (error_found)
  );

  error_event_t error_event_d, error_event_q;

  always_comb begin
    error_event_d = '0;
    error_event_d.valid = report_errors && error_found;
    error_event_d.kind = (uncorrectable_i != '0) ? EvTagUncorr : EvTagCorrected;
    error_event_d.set = pass_i.set;
    error_event_d.way = error_way;
    error_event_d.line_addr = pass_i.line_addr;
    error_event_d.agent = pass_i.agent;
    error_event_d.opcode = pass_i.opcode;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_event_q <= '0;
    end else begin
      error_event_q <= error_event_d;
    end
  end

  assign error_event_o = error_event_q;

  `SMN_ASSERT(ErrorPickAgrees, !report_errors || !error_found || error_onehot[error_way])
  `SMN_ASSERT_KNOWN(EventKnown, error_event_o.valid)
  `SMN_COVER(UncorrectableSeen, error_event_o.valid && error_event_o.kind == EvTagUncorr)

endmodule
