// Proof harness of smn_rr_arb: free requests and advance after one reset cycle

module smn_rr_arb_formal #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         advance_i
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  logic [N-1:0] grant;
  logic [IdxW-1:0] grant_index;
  logic valid;

  smn_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req_i),
      .advance_i    (advance_i),
      .grant_o      (grant),
      .grant_index_o(grant_index),
      .valid_o      (valid)
  );

  smn_rr_arb_check #(
      .N(N)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req_i),
      .advance_i    (advance_i),
      .grant_o      (grant),
      .grant_index_o(grant_index),
      .valid_o      (valid)
  );

endmodule
