// Flop-based FIFO

`include "smn_assert.svh"

module smn_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 2,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  T                  data_i,
    output logic              full_o,
    input  logic              pop_i,
    output T                  data_o,
    output logic              empty_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  T [DEPTH-1:0] storage_q;
  logic [PtrW-1:0] read_ptr_q, write_ptr_q;
  logic [CountW-1:0] count_q;

  assign full_o  = (count_q == CountW'(DEPTH));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;
  // The pointer never passes DEPTH-1; the guard keeps non-power-of-two
  // depths free of an out-of-range read
  always_comb begin
    data_o = storage_q[0];
    for (int entry = 1; entry < DEPTH; entry++) begin
      if (read_ptr_q == PtrW'(entry)) begin
        data_o = storage_q[entry];
      end
    end
  end

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (pop_i) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  // Storage needs no reset, it is only read behind count
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      storage_q[write_ptr_q] <= data_i;
    end
  end

  `SMN_ASSERT(PushWhenFull, push_i |-> !full_o || pop_i)
  `SMN_ASSERT(PopWhenEmpty, pop_i |-> !empty_o)

endmodule
