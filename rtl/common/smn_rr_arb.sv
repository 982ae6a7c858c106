// Round-robin arbiter; the priority moves past the winner when advance_i is set

`include "smn_assert.svh"

module smn_rr_arb #(
  parameter int unsigned N = 4,
  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic [N-1:0]    req_i,
  input  logic            advance_i,
  output logic [N-1:0]    grant_o,
  output logic [IdxW-1:0] grant_index_o,
  output logic            valid_o
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant, plain_grant;

  assign masked_req = req_i & mask_q;

  // Lowest set bit
  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant = req_i & (~req_i + 1'b1);

  assign grant_o = (|masked_req) ? masked_grant : plain_grant;
  assign valid_o = |req_i;

  always_comb begin
    grant_index_o = '0;
    for (int i = 0; i < N; i++) begin
      if (grant_o[i]) begin
        grant_index_o = IdxW'(i);
      end
    end
  end

  // Everything above the winner keeps priority next time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && valid_o) begin
      mask_q <= ~((grant_o << 1) - N'(1));
    end
  end

  `SMN_ASSERT(GrantOneHot, $onehot0(grant_o))
  `SMN_ASSERT(GrantOnlyRequested, (grant_o & ~req_i) == '0)

endmodule
