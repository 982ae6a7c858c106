// Flop FIFO that takes up to two entries a cycle, lane 0 ahead of lane 1
//
// An empty FIFO can pop the entry pushed in the same cycle. That entry never
// shows on data_o, so the reader takes it from its own copy of the push.

`include "smn_assert.svh"

module smn_router_fifo2 #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CountW = $clog2(DEPTH + 1),
    localparam int unsigned PtrW = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [       1:0] push_i,
    input  T     [       1:0] data_i,
    input  logic              pop_i,
    output T                  data_o,
    output logic              empty_o,
    output logic [CountW-1:0] count_o
);

  T [DEPTH-1:0] storage_q;
  logic [PtrW-1:0] read_ptr_q, write_ptr_q;
  logic [PtrW-1:0] write_ptr_1, write_ptr_2;
  logic [CountW-1:0] count_q, count_d;
  logic [1:0] push_count;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign write_ptr_1 = next_ptr(write_ptr_q);
  assign write_ptr_2 = next_ptr(write_ptr_1);
  assign push_count  = 2'(push_i[0]) + 2'(push_i[1]);

  // The pointer never passes DEPTH-1; the guard keeps depths that are not
  // a power of two free of an out-of-range read
  always_comb begin
    data_o = storage_q[0];
    for (int unsigned entry = 1; entry < DEPTH; entry++) begin
      if (read_ptr_q == PtrW'(entry)) begin
        data_o = storage_q[entry];
      end
    end
  end

  assign empty_o = (count_q == '0);
  assign count_o = count_q;

  // The pop can come late, so both counts are formed ahead of it
  logic [CountW-1:0] count_pushed;

  assign count_pushed = count_q + CountW'(push_count);
  assign count_d = pop_i ? count_pushed - 1'b1 : count_pushed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_count == 2'd1) begin
        write_ptr_q <= write_ptr_1;
      end else if (push_count == 2'd2) begin
        write_ptr_q <= write_ptr_2;
      end
      if (pop_i) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      count_q <= count_d;
    end
  end

  // Storage needs no reset, it is only read behind the count
  always_ff @(posedge clk_i) begin
    if (push_i[0]) begin
      storage_q[write_ptr_q] <= data_i[0];
    end
    if (push_i[1]) begin
      storage_q[push_i[0]?write_ptr_1 : write_ptr_q] <= data_i[1];
    end
  end

  `SMN_ASSERT(Overflow, 32'(count_q) + 32'(push_count) - 32'(pop_i) <= DEPTH)
  `SMN_ASSERT(PopWhenEmpty, pop_i |-> !empty_o || (push_i != '0))

endmodule
