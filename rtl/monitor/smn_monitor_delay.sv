// Fixed delay line with a reset value

`include "smn_assert.svh"

module smn_monitor_delay #(
    parameter type T = logic,
    parameter int unsigned STAGES = 1,
    parameter T RESET = T'(0)
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  T     data_i,
    output T     data_o
);

  // The stages hold the complement of the data. The library's only flop with
  // a reset has an inverted output, so the last stage then drives the port
  // without an inverter, which the port's budget has no room for.
  T [STAGES-1:0] stage_n_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_n_q <= ~{STAGES{RESET}};
    end else begin
      stage_n_q[0] <= ~data_i;
      for (int unsigned k = 1; k < STAGES; k++) begin
        stage_n_q[k] <= stage_n_q[k-1];
      end
    end
  end

  assign data_o = ~stage_n_q[STAGES-1];

  `SMN_ASSERT_INIT(AtLeastOneStage, STAGES >= 1)

endmodule
