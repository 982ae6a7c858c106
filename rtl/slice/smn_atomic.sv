// Far atomics of one slice, placed between the trackers' line writes and the data array

// A tracker sends an atomic as a line write that carries the whole line, and the operand and
// compare value wait here from the request's WDAT beat. The old value is picked out of the line,
// the new one is computed over three stages with the 64-bit add and compare split at bit 32, and
// the line goes on with the new value merged in and one response beat holding the old value.
// Every other write passes straight through while no atomic result waits.

`include "smn_assert.svh"

module smn_atomic
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter  int unsigned TRACKERS = 48,
    localparam int unsigned ValueW   = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Beat 0 of a request's write data
    input logic                       operand_valid_i,
    input tracker_id_t                operand_tracker_i,
    input logic        [2*ValueW-1:0] operand_i,

    // Line writes from the trackers
    input  logic        write_valid_i,
    input  data_write_t write_i,
    output logic        write_ready_o,

    // Line writes toward the data array
    output logic                     write_valid_o,
    output data_write_t              write_o,
    output logic        [ValueW-1:0] old_value_o,
    input  logic                     write_ready_i
);

  localparam int unsigned TrackerBits = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam int unsigned HalfW = ValueW / 2;
  localparam int unsigned OperandW = 2 * ValueW;
  localparam int unsigned Words = LineW / ValueW;
  localparam int unsigned Halves = LineW / HalfW;

  // Flow control. The pipeline moves while the two-entry result queue has a free place by its
  // registered count, so the array's ready fans out to no stage register.
  typedef struct packed {
    data_write_t       write;
    logic [ValueW-1:0] old_value;
  } result_t;

  logic advance;
  logic is_atomic;
  logic take_atomic;
  logic plain_valid;
  logic present_plain;
  logic plain_held_q;
  logic result_push, result_pop, result_full, result_empty;
  logic [1:0] result_count;
  result_t result_in, result_head;

  assign is_atomic = write_valid_i && write_i.atomic.valid;
  assign plain_valid = write_valid_i && !write_i.atomic.valid;
  assign advance = (result_count < 2'd2);
  assign take_atomic = is_atomic && advance;

  // A plain write goes out when no result waits, and once refused it stays on the output
  // until taken, whatever results queue up behind it
  assign present_plain = plain_held_q || (plain_valid && result_empty);
  assign result_pop = !present_plain && !result_empty && write_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plain_held_q <= 1'b0;
    end else begin
      plain_held_q <= present_plain && !write_ready_i;
    end
  end

  assign write_ready_o = is_atomic ? advance : (present_plain && write_ready_i);
  assign write_valid_o = present_plain || !result_empty;
  assign write_o = present_plain ? write_i : result_head.write;
  assign old_value_o = present_plain ? '0 : result_head.old_value;

  // Operand store, one WDAT beat per tracker
  logic [OperandW-1:0] operand_rdata;

  smn_ram_1r1w #(
      .WIDTH(OperandW),
      .DEPTH(TRACKERS)
  ) u_operands (
      .clk_i  (clk_i),
      .we_i   (operand_valid_i),
      .waddr_i(operand_tracker_i[TrackerBits-1:0]),
      .wdata_i(operand_i),
      .re_i   (take_atomic),
      .raddr_i(write_i.tracker[TrackerBits-1:0]),
      .rdata_o(operand_rdata)
  );

  // Stage 1: old value, operand and compare value, zero-extended for 32 bits
  logic                     s1_valid_q;
  data_write_t              s1_write_q;
  logic        [ValueW-1:0] s1_old;
  logic        [ValueW-1:0] s1_operand;
  logic        [ValueW-1:0] s1_compare;

  always_comb begin
    logic [ValueW-1:0] word;
    logic [ HalfW-1:0] half;
    word = '0;
    half = '0;
    for (int unsigned index = 0; index < Words; index++) begin
      if (s1_write_q.atomic.offset[5:3] == 3'(index)) begin
        word = s1_write_q.data[index*ValueW+:ValueW];
      end
    end
    for (int unsigned index = 0; index < Halves; index++) begin
      if (s1_write_q.atomic.offset[5:2] == 4'(index)) begin
        half = s1_write_q.data[index*HalfW+:HalfW];
      end
    end
    if (s1_write_q.atomic.size == AtomicSize64) begin
      s1_old = word;
      s1_operand = operand_rdata[ValueW-1:0];
      s1_compare = operand_rdata[ValueW+:ValueW];
    end else begin
      s1_old = {{HalfW{1'b0}}, half};
      s1_operand = {{HalfW{1'b0}}, operand_rdata[HalfW-1:0]};
      s1_compare = {{HalfW{1'b0}}, operand_rdata[ValueW+:HalfW]};
    end
  end

  // Stage 2: low halves
  logic                     s2_valid_q;
  data_write_t              s2_write_q;
  logic        [ValueW-1:0] s2_old_q;
  logic        [ValueW-1:0] s2_operand_q;
  logic        [ValueW-1:0] s2_compare_q;
  logic        [ HalfW-1:0] s2_sum_low;
  logic                     s2_carry;
  logic                     s2_less_low;
  logic                     s2_equal_low;

  assign {s2_carry, s2_sum_low} = {1'b0, s2_old_q[HalfW-1:0]} + {1'b0, s2_operand_q[HalfW-1:0]};
  assign s2_less_low = s2_old_q[HalfW-1:0] < s2_operand_q[HalfW-1:0];
  assign s2_equal_low = s2_old_q[HalfW-1:0] == s2_compare_q[HalfW-1:0];

  // Stage 3: high halves
  logic                     s3_valid_q;
  data_write_t              s3_write_q;
  logic        [ValueW-1:0] s3_old_q;
  logic        [ValueW-1:0] s3_operand_q;
  logic        [ HalfW-1:0] s3_compare_high_q;
  logic        [ HalfW-1:0] s3_sum_low_q;
  logic                     s3_carry_q;
  logic                     s3_less_low_q;
  logic                     s3_equal_low_q;
  logic        [ HalfW-1:0] s3_sum_high;
  logic                     s3_less_high;
  logic                     s3_same_high;
  logic                     s3_equal_high;

  assign s3_sum_high = s3_old_q[ValueW-1:HalfW] + s3_operand_q[ValueW-1:HalfW] + HalfW'(s3_carry_q);
  assign s3_less_high = s3_old_q[ValueW-1:HalfW] < s3_operand_q[ValueW-1:HalfW];
  assign s3_same_high = s3_old_q[ValueW-1:HalfW] == s3_operand_q[ValueW-1:HalfW];
  assign s3_equal_high = s3_old_q[ValueW-1:HalfW] == s3_compare_high_q;

  // Stage 4: pick the new value and merge it into the line
  logic                     s4_valid_q;
  data_write_t              s4_write_q;
  logic        [ValueW-1:0] s4_old_q;
  logic        [ValueW-1:0] s4_operand_q;
  logic        [ValueW-1:0] s4_sum_q;
  logic                     s4_less_high_q;
  logic                     s4_same_high_q;
  logic                     s4_less_low_q;
  logic                     s4_equal_q;
  logic                     s4_less_unsigned;
  logic                     s4_less_signed;
  logic                     s4_old_sign;
  logic                     s4_operand_sign;
  logic        [ValueW-1:0] s4_new;
  logic                     s4_failed;
  data_write_t              s4_result;

  // Zero-extended 32-bit values compare like their low halves, so only the sign bit moves
  assign s4_less_unsigned = s4_less_high_q || (s4_same_high_q && s4_less_low_q);
  assign s4_old_sign = (s4_write_q.atomic.size == AtomicSize64) ? s4_old_q[ValueW-1] :
      s4_old_q[HalfW-1];
  assign s4_operand_sign = (s4_write_q.atomic.size == AtomicSize64) ? s4_operand_q[ValueW-1] :
      s4_operand_q[HalfW-1];
  assign s4_less_signed = (s4_old_sign != s4_operand_sign) ? s4_old_sign : s4_less_unsigned;

  always_comb begin
    case (s4_write_q.atomic.op)
      AtomicAdd:  s4_new = s4_sum_q;
      AtomicSwap: s4_new = s4_operand_q;
      AtomicCas:  s4_new = s4_equal_q ? s4_operand_q : s4_old_q;
      AtomicSmax: s4_new = s4_less_signed ? s4_operand_q : s4_old_q;
      AtomicSmin: s4_new = s4_less_signed ? s4_old_q : s4_operand_q;
      AtomicUmax: s4_new = s4_less_unsigned ? s4_operand_q : s4_old_q;
      AtomicUmin: s4_new = s4_less_unsigned ? s4_old_q : s4_operand_q;
      default:    s4_new = s4_old_q;
    endcase
  end

  // Without an operand the line is written as it came, because it may hold an owner's dirty
  // data, and without a readable line nothing is written
  assign s4_failed = s4_write_q.error || s4_write_q.atomic.protocol_error;

  always_comb begin
    s4_result = s4_write_q;
    if (!s4_failed && s4_write_q.atomic.size == AtomicSize64) begin
      for (int unsigned index = 0; index < Words; index++) begin
        if (s4_write_q.atomic.offset[5:3] == 3'(index)) begin
          s4_result.data[index*ValueW+:ValueW] = s4_new;
        end
      end
    end else if (!s4_failed) begin
      for (int unsigned index = 0; index < Halves; index++) begin
        if (s4_write_q.atomic.offset[5:2] == 4'(index)) begin
          s4_result.data[index*HalfW+:HalfW] = s4_new[HalfW-1:0];
        end
      end
    end
    s4_result.write = s4_write_q.write && !s4_write_q.error;
    s4_result.respond = 1'b1;
    s4_result.header.single = 1'b1;
    s4_result.header.protocol_error = s4_write_q.atomic.protocol_error;
  end

  // Pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= take_atomic;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      s1_write_q <= write_i;

      s2_write_q <= s1_write_q;
      s2_old_q <= s1_old;
      s2_operand_q <= s1_operand;
      s2_compare_q <= s1_compare;

      s3_write_q <= s2_write_q;
      s3_old_q <= s2_old_q;
      s3_operand_q <= s2_operand_q;
      s3_compare_high_q <= s2_compare_q[ValueW-1:HalfW];
      s3_sum_low_q <= s2_sum_low;
      s3_carry_q <= s2_carry;
      s3_less_low_q <= s2_less_low;
      s3_equal_low_q <= s2_equal_low;

      s4_write_q <= s3_write_q;
      s4_old_q <= s3_old_q;
      s4_operand_q <= s3_operand_q;
      s4_sum_q <= {s3_sum_high, s3_sum_low_q};
      s4_less_high_q <= s3_less_high;
      s4_same_high_q <= s3_same_high;
      s4_less_low_q <= s3_less_low_q;
      s4_equal_q <= s3_equal_low_q && s3_equal_high;
    end
  end

  // Result queue
  assign result_push = advance && s4_valid_q;
  assign result_in   = '{write: s4_result, old_value: s4_failed ? '0 : s4_old_q};

  smn_fifo #(
      .T    (result_t),
      .DEPTH(2)
  ) u_results (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (result_push),
      .data_i (result_in),
      .full_o (result_full),
      .pop_i  (result_pop),
      .data_o (result_head),
      .empty_o(result_empty),
      .count_o(result_count)
  );

  // Assertions
  logic aligned;

  assign aligned = (write_i.atomic.size == AtomicSize64) ? (write_i.atomic.offset[2:0] == '0) :
      (write_i.atomic.offset[1:0] == '0);

  `SMN_ASSERT(AtomicAligned, is_atomic |-> aligned)
  `SMN_ASSERT(AtomicOpDefined, is_atomic |-> write_i.atomic.op != 3'd7)
  `SMN_ASSERT(AtomicResponds, is_atomic |-> write_i.respond)
  `SMN_ASSERT(AtomicTrackerInRange, is_atomic |-> 32'(write_i.tracker) < TRACKERS)
  `SMN_ASSERT(OperandTrackerInRange, operand_valid_i |-> 32'(operand_tracker_i) < TRACKERS)
  `SMN_ASSERT(OutputStable, write_valid_o && !write_ready_i |=> write_valid_o && $stable(write_o))
  `SMN_ASSERT(PassThroughNotAtomic, present_plain |-> !write_o.atomic.valid)
  `SMN_ASSERT(ResultRoom, result_push |-> !result_full || result_pop)
  `SMN_ASSERT_KNOWN(ValidKnown, write_valid_o)
  `SMN_ASSERT_KNOWN(ReadyKnown, write_ready_o)
  `SMN_ASSERT_VALID_KNOWN(AtomicKnown, is_atomic, write_i)
  `SMN_COVER(AtomicBlocked, !result_empty && !present_plain && !write_ready_i)
  `SMN_COVER(ResultsBehindPlain, plain_held_q && !result_empty)
  `SMN_COVER(FullPipeline, s1_valid_q && s2_valid_q && s3_valid_q && s4_valid_q && result_full)

endmodule
