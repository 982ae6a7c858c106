// Ordering checker for smn_fifo, used by the proof and bound into simulation

// We follow one pushed entry, picked at random, and count the entries in front of it. It must
// stay inside the queue and reach the head exactly when those entries have left, with its data
// unchanged. Because any entry can be picked, entries are never lost, duplicated or reordered.
module smn_fifo_check #(
    parameter  int unsigned DEPTH  = 2,
    parameter  int unsigned WIDTH  = 1,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              push_i,
    input logic [ WIDTH-1:0] data_i,
    input logic              full_o,
    input logic              pop_i,
    input logic [ WIDTH-1:0] data_o,
    input logic              empty_o,
    input logic [CountW-1:0] count_o
);

  // Which push to follow
`ifdef FORMAL
  (* anyseq *) logic pick;
`else
  logic pick;
  always_ff @(posedge clk_i) pick <= ($urandom_range(7) == 0);
`endif

  logic              tracking_q;
  logic [ WIDTH-1:0] tracked_q;
  logic [CountW-1:0] ahead_q;
  logic              start;

  assign start = push_i && !tracking_q && pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      tracked_q <= '0;
      ahead_q <= '0;
    end else if (start) begin
      tracking_q <= 1'b1;
      tracked_q <= data_i;
      ahead_q <= count_o - CountW'(pop_i);
    end else if (tracking_q && pop_i) begin
      if (ahead_q == '0) begin
        tracking_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Environment: the users never overfill or underflow the queue
`ifdef FORMAL
  PushFits :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !push_i || !full_o || pop_i);
  PopHasEntry :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !pop_i || !empty_o);
`endif

  // Count and flags
  CountInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_o) <= DEPTH);
  FullFlag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_o == (32'(count_o) == DEPTH));
  EmptyFlag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty_o == (count_o == '0));

  // The followed entry stays queued and leaves in order with its data
  TrackedQueued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tracking_q || ahead_q < count_o);
  TrackedInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(tracking_q && ahead_q == '0) || data_o == tracked_q);

`ifdef FORMAL
  // The proof must reach a followed entry leaving a full queue
  TrackedLeavesLate :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      tracking_q && pop_i && ahead_q == '0 && 32'(count_o) == DEPTH);
`endif

endmodule

`ifndef FORMAL
bind smn_fifo smn_fifo_check #(
    .DEPTH(DEPTH),
    .WIDTH($bits(T))
) u_fifo_check (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .data_i (data_i),
    .full_o (full_o),
    .pop_i  (pop_i),
    .data_o (data_o),
    .empty_o(empty_o),
    .count_o(count_o)
);
`endif
