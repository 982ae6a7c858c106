// Round-robin arbiter; the priority moves past the winner when advance_i is set
//
// The lowest request above the last winner wins, else the lowest request.
// Both picks come from a Kogge-Stone prefix OR rather than a carry chain, and
// the next mask is taken from the same prefix, so it does not wait for the
// grant. Wide arbiters in the router and the slices rely on the log depth.

`include "smn_assert.svh"

module smn_rr_arb #(
    parameter  int unsigned N    = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    input  logic            advance_i,
    output logic [   N-1:0] grant_o,
    output logic [IdxW-1:0] grant_index_o,
    output logic            valid_o
);

  // Bit i is set when any bit below i is set
  function automatic logic [N-1:0] any_below(logic [N-1:0] bits);
    logic [N-1:0] prefix;
    prefix = bits << 1;
    for (int unsigned shift = 1; shift < N; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    return prefix;
  endfunction

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_below, plain_below;
  logic masked_any;

  assign masked_req = req_i & mask_q;
  assign masked_below = any_below(masked_req);
  assign plain_below = any_below(req_i);
  assign masked_any = masked_below[N-1] || masked_req[N-1];

  assign grant_o = masked_any ? (masked_req & ~masked_below) : (req_i & ~plain_below);
  assign valid_o = plain_below[N-1] || req_i[N-1];

  // Index of the one-hot grant
  always_comb begin
    grant_index_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      grant_index_o |= IdxW'(i) & {IdxW{grant_o[i]}};
    end
  end

  // Everything above the winner keeps priority next time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && valid_o) begin
      mask_q <= masked_any ? masked_below : plain_below;
    end
  end

  `SMN_ASSERT(GrantOneHot, $onehot0(grant_o))
  `SMN_ASSERT(GrantOnlyRequested, (grant_o & ~req_i) == '0)
  `SMN_ASSERT(GrantWhenRequested, valid_o == (req_i != '0))

endmodule
