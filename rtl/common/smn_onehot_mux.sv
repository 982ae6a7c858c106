// One-hot multiplexer for any packed type

`include "smn_assert.svh"

module smn_onehot_mux #(
    parameter int unsigned N = 2,
    parameter type T = logic
) (
    // Clock and reset only time the assertions
    input logic clk_i,
    input logic rst_ni,

    input  T     [N-1:0] in_i,
    input  logic [N-1:0] select_i,
    output T             out_o
);

  localparam int unsigned W = $bits(T);

  // An empty select gives zero
  always_comb begin
    logic [W-1:0] value;
    value = '0;
    for (int unsigned i = 0; i < N; i++) begin
      value |= in_i[i] & {W{select_i[i]}};
    end
    out_o = T'(value);
  end

  `SMN_ASSERT_KNOWN(SelectKnown, select_i)
  `SMN_ASSERT(SelectOneHot, $onehot0(select_i))

endmodule
