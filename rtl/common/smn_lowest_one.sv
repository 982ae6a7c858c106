// Lowest set bit of a vector, one-hot and as an index

module smn_lowest_one #(
    parameter int unsigned N = 16,
    localparam int unsigned IndexW = (N > 1) ? unsigned'($clog2(N)) : 1
) (
    input  logic [     N-1:0] in_i,
    output logic [     N-1:0] onehot_o,
    output logic [IndexW-1:0] index_o,
    output logic              valid_o
);

  assign onehot_o = in_i & (~in_i + 1'b1);
  assign valid_o  = |in_i;

  // Each index bit is the OR of the one-hot bits whose position has it set
  always_comb begin
    index_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      index_o |= IndexW'(i) & {IndexW{onehot_o[i]}};
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(in_i)) begin
      assert ($onehot0(onehot_o))
      else $error("lowest-one output is not one-hot");
    end
  end
`endif

endmodule
