// Grant checker for smn_rr_arb, used by the proof and bound into simulation

// The checks look at the ports only. A grant counts once advance_i takes it, and a requester
// that stays asserted must win before N such grants have gone to the others.
module smn_rr_arb_check #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned WaitW = $clog2(N + 1)
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic [   N-1:0] req_i,
    input logic            advance_i,
    input logic [   N-1:0] grant_o,
    input logic [IdxW-1:0] grant_index_o,
    input logic            valid_o
);

  // Shape of the grant
  GrantOneHot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & (grant_o - 1'b1)) == '0);
  GrantRequested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
  GrantWhenAsked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i == '0) || (grant_o != '0));
  ValidIsAnyRequest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == |req_i);
  IndexMatches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_o || grant_o[grant_index_o]);

  // Taken grants that went to others while each requester waited
  logic [N-1:0][WaitW-1:0] waited_q;

  for (genvar r = 0; r < N; r++) begin : g_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waited_q[r] <= '0;
      end else if (!req_i[r] || (grant_o[r] && advance_i)) begin
        waited_q[r] <= '0;
      end else if (valid_o && advance_i) begin
        waited_q[r] <= waited_q[r] + 1'b1;
      end
    end

    WaitBounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(waited_q[r]) < N);
  end

`ifdef FORMAL
  // The proof must reach a requester that waits for all the others
  LongestWait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) 32'(waited_q[0]) == N - 1);
`endif

endmodule

`ifndef FORMAL
bind smn_rr_arb smn_rr_arb_check #(
    .N(N)
) u_rr_arb_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (req_i),
    .advance_i    (advance_i),
    .grant_o      (grant_o),
    .grant_index_o(grant_index_o),
    .valid_o      (valid_o)
);
`endif
