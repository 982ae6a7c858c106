// Background scrub walk of one slice: the next way to check, offered every INTERVAL + 1 cycles

`include "smn_assert.svh"

module smn_scrub_walk
  import smn_pkg::*;
#(
    parameter int unsigned SETS = 2048
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        enable_i,
    input logic [15:0] interval_i,

    // A step is taken in the cycle it enters the tag pipeline
    output logic       step_valid_o,
    output maint_req_t step_o,
    input  logic       step_taken_i
);

  localparam int unsigned SetW = $clog2(SETS);

  logic [SetW-1:0] set_q;
  way_t way_q;
  logic [15:0] since_q;

  // The count starts full, so the first step is offered as soon as the walk is enabled
  assign step_valid_o = enable_i && (since_q >= interval_i);

  always_comb begin
    step_o = '0;
    step_o.kind = MaintScrub;
    step_o.set = 11'(set_q);
    step_o.way = way_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q   <= '0;
      way_q   <= '0;
      since_q <= '1;
    end else if (step_valid_o && step_taken_i) begin
      since_q <= '0;
      way_q   <= way_q + 1'b1;
      if (way_q == way_t'(Ways - 1)) begin
        set_q <= (set_q == SetW'(SETS - 1)) ? '0 : set_q + 1'b1;
      end
    end else if (since_q != '1) begin
      since_q <= since_q + 1'b1;
    end
  end

  `SMN_ASSERT(TakenOnlyWhenOffered, step_taken_i |-> step_valid_o)
  `SMN_ASSERT(SetInRange, 32'(set_q) < SETS)
  `SMN_ASSERT_KNOWN(StepValidKnown, step_valid_o)
  `SMN_COVER(WalkWraps,
             step_valid_o && step_taken_i && set_q == SetW'(SETS - 1) && way_q == way_t'(Ways - 1))

endmodule
