// Round-robin pick of one tracker's message into a registered output

`include "smn_assert.svh"

module smn_tracker_port #(
    parameter type T = logic,
    parameter int unsigned N = 4
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] request_i,
    input  T     [N-1:0] data_i,
    output logic [N-1:0] issued_o,
    output logic         valid_o,
    output T             data_o,
    input  logic         ready_i
);

  localparam int unsigned IndexW = (N > 1) ? unsigned'($clog2(N)) : 1;

  logic load;
  logic [N-1:0] grant;
  logic [IndexW-1:0] unused_grant_index;
  logic any_request;
  logic valid_q;
  T data_q;
  T picked;

  assign load = !valid_q || ready_i;

  smn_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (request_i),
      .advance_i    (load),
      .grant_o      (grant),
      .grant_index_o(unused_grant_index),
      .valid_o      (any_request)
  );

  assign issued_o = load ? grant : '0;

  // One-hot select, which keeps the encoder off the path
  smn_onehot_mux #(
      .N(N),
      .T(T)
  ) u_select (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .in_i    (data_i),
      .select_i(grant),
      .out_o   (picked)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (load) begin
      valid_q <= any_request;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load && any_request) begin
      data_q <= picked;
    end
  end

  assign valid_o = valid_q;
  assign data_o  = data_q;

  `SMN_ASSERT(OutputKnown, valid_o |-> !$isunknown(data_o))
  `SMN_ASSERT(HeldUntilReady, valid_o && !ready_i |=> valid_o && $stable(data_o))
  `SMN_ASSERT(IssuedOneHot, $onehot0(issued_o))

endmodule
