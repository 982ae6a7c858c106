// Proof harness of smn_fifo: free pushes, pops and data after one reset cycle

module smn_fifo_formal #(
    parameter  int unsigned DEPTH  = 3,
    parameter  int unsigned WIDTH  = 4,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             push_i,
    input logic [WIDTH-1:0] data_i,
    input logic             pop_i
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  logic full, empty;
  logic [ WIDTH-1:0] data_out;
  logic [CountW-1:0] count;

  smn_fifo #(
      .T    (logic [WIDTH-1:0]),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (data_i),
      .full_o (full),
      .pop_i  (pop_i),
      .data_o (data_out),
      .empty_o(empty),
      .count_o(count)
  );

  smn_fifo_check #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (data_i),
      .full_o (full),
      .pop_i  (pop_i),
      .data_o (data_out),
      .empty_o(empty),
      .count_o(count)
  );

endmodule
