// Self-checking testbench of the atomics unit

`timescale 1ns / 1ps

module tb_atomic;
  import smn_pkg::*;
  import smn_slice_pkg::*;

  localparam int unsigned TRACKERS = 48;
  localparam int unsigned Latency = 6;
  localparam int unsigned RandomWrites = 20000;
  localparam int unsigned MaxCycles = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic                operand_valid;
  tracker_id_t         operand_tracker;
  logic        [127:0] operand;
  logic                in_valid;
  data_write_t         in_write;
  logic                in_ready;
  logic                out_valid;
  data_write_t         out_write;
  logic        [ 63:0] out_old_value;
  logic                out_ready;

  smn_atomic #(
      .TRACKERS(TRACKERS)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .operand_valid_i  (operand_valid),
      .operand_tracker_i(operand_tracker),
      .operand_i        (operand),
      .write_valid_i    (in_valid),
      .write_i          (in_write),
      .write_ready_o    (in_ready),
      .write_valid_o    (out_valid),
      .write_o          (out_write),
      .old_value_o      (out_old_value),
      .write_ready_i    (out_ready)
  );

  // Reference: the operation on byte-addressed memory, written from the encoding table
  function automatic logic [63:0] reference_value(atomic_op_e op, atomic_size_e size,
                                                  logic [63:0] old, logic [63:0] operand,
                                                  logic [63:0] compare);
    logic [63:0] result;
    if (size == AtomicSize64) begin
      case (op)
        AtomicAdd: result = old + operand;
        AtomicSwap: result = operand;
        AtomicCas: result = (old == compare) ? operand : old;
        AtomicSmax: result = ($signed(old) > $signed(operand)) ? old : operand;
        AtomicSmin: result = ($signed(old) < $signed(operand)) ? old : operand;
        AtomicUmax: result = (old > operand) ? old : operand;
        AtomicUmin: result = (old < operand) ? old : operand;
        default: result = 'x;
      endcase
    end else begin
      logic [31:0] m, d, c, r;
      m = old[31:0];
      d = operand[31:0];
      c = compare[31:0];
      case (op)
        AtomicAdd: r = m + d;
        AtomicSwap: r = d;
        AtomicCas: r = (m == c) ? d : m;
        AtomicSmax: r = ($signed(m) > $signed(d)) ? m : d;
        AtomicSmin: r = ($signed(m) < $signed(d)) ? m : d;
        AtomicUmax: r = (m > d) ? m : d;
        AtomicUmin: r = (m < d) ? m : d;
        default: r = 'x;
      endcase
      result = {32'd0, r};
    end
    return result;
  endfunction

  function automatic int unsigned size_bytes(atomic_size_e size);
    return (size == AtomicSize64) ? 8 : 4;
  endfunction

  function automatic logic [63:0] read_bytes(line_t line, int unsigned offset, int unsigned count);
    logic [63:0] value = '0;
    for (int unsigned i = 0; i < count; i++) begin
      value[8*i+:8] = line[8*(offset+i)+:8];
    end
    return value;
  endfunction

  function automatic line_t write_bytes(line_t line, int unsigned offset, int unsigned count,
                                        logic [63:0] value);
    for (int unsigned i = 0; i < count; i++) begin
      line[8*(offset+i)+:8] = value[8*i+:8];
    end
    return line;
  endfunction

  // Operand store as the testbench sees it, and the expected outputs
  logic [127:0] operands[TRACKERS];
  logic operand_known[TRACKERS];
  typedef struct {
    data_write_t write;
    logic [63:0] old_value;
  } result_t;

  result_t expected_atomic[$];
  data_write_t expected_plain[$];
  int unsigned errors = 0;
  int unsigned checked_atomic = 0;
  int unsigned checked_plain = 0;
  int unsigned accepted_atomic = 0;
  int unsigned ready_percent = 100;

  function automatic result_t expect_of(data_write_t request);
    result_t result;
    int unsigned bytes;
    int unsigned offset;
    logic [63:0] old, value, operand_value, compare_value;
    logic [127:0] stored;
    stored = operands[request.tracker];
    bytes = size_bytes(request.atomic.size);
    offset = request.atomic.offset;
    old = read_bytes(request.data, offset, bytes);
    operand_value = (bytes == 8) ? stored[63:0] : {32'd0, stored[31:0]};
    compare_value = (bytes == 8) ? stored[127:64] : {32'd0, stored[95:64]};
    value =
        reference_value(request.atomic.op, request.atomic.size, old, operand_value, compare_value);
    result.write = request;
    result.write.respond = 1'b1;
    result.write.header.single = 1'b1;
    result.write.header.protocol_error = request.atomic.protocol_error;
    result.old_value = '0;
    if (request.error) begin
      result.write.write = 1'b0;
    end else if (!request.atomic.protocol_error) begin
      result.old_value  = old;
      result.write.data = write_bytes(request.data, offset, bytes, value);
    end
    return result;
  endfunction

  // Operands are mostly corner values, so carries, sign changes and equality come up often
  function automatic logic [63:0] corner_value();
    logic [63:0] value;
    case ($urandom_range(
        0, 11
    ))
      0: value = 64'd0;
      1: value = 64'd1;
      2: value = '1;
      3: value = 64'h8000_0000_0000_0000;
      4: value = 64'h7fff_ffff_ffff_ffff;
      5: value = 64'h0000_0000_ffff_ffff;
      6: value = 64'h0000_0000_8000_0000;
      7: value = 64'h0000_0000_7fff_ffff;
      8: value = 64'hffff_ffff_0000_0000;
      9: value = 64'h0000_0001_0000_0000;
      default: value = {$urandom(), $urandom()};
    endcase
    return value;
  endfunction

  function automatic line_t random_line();
    line_t line;
    for (int unsigned word = 0; word < LineW / 32; word++) begin
      line[32*word+:32] = $urandom();
    end
    return line;
  endfunction

  function automatic data_write_t random_plain();
    data_write_t request = '0;
    request.set = set_t'($urandom());
    request.way = way_t'($urandom());
    request.tracker = tracker_id_t'($urandom_range(0, TRACKERS - 1));
    request.write = 1'b1;
    request.respond = 1'($urandom_range(0, 1));
    request.header.agent = agent_id_t'($urandom_range(0, NumAgents - 1));
    request.header.txn_id = txn_id_t'($urandom());
    request.header.state = priv_state_e'($urandom_range(0, 2));
    request.data = random_line();
    request.error = ($urandom_range(0, 9) == 0);
    return request;
  endfunction

  function automatic data_write_t atomic_request(
      int unsigned tracker, atomic_op_e op, atomic_size_e size, int unsigned offset, line_t line);
    data_write_t request = '0;
    request.set = set_t'($urandom());
    request.way = way_t'($urandom());
    request.tracker = tracker_id_t'(tracker);
    request.write = 1'b1;
    request.respond = 1'b1;
    request.header.agent = agent_id_t'($urandom_range(0, NumAgents - 1));
    request.header.txn_id = txn_id_t'($urandom());
    request.header.handle.tracker = tracker_id_t'(tracker);
    request.header.state = PrivI;
    request.data = line;
    request.atomic.valid = 1'b1;
    request.atomic.op = op;
    request.atomic.size = size;
    request.atomic.offset = 6'(offset);
    return request;
  endfunction

  function automatic int unsigned random_offset(atomic_size_e size);
    return (size == AtomicSize64) ? 8 * $urandom_range(0, 7) : 4 * $urandom_range(0, 15);
  endfunction

  // Driving: one operand write and one line write a cycle at most
  task automatic load_operand(int unsigned tracker, logic [127:0] value);
    operand_valid <= 1'b1;
    operand_tracker <= tracker_id_t'(tracker);
    operand <= value;
    @(posedge clk);
    operand_valid <= 1'b0;
    operands[tracker] = value;
    operand_known[tracker] = 1'b1;
  endtask

  task automatic send(data_write_t request);
    in_valid <= 1'b1;
    in_write <= request;
    do begin
      @(posedge clk);
    end while (!in_ready);
    in_valid <= 1'b0;
  endtask

  // Expectations are taken at the accepting edge, from the operands as they were before it
  always @(posedge clk) begin
    if (rst_n && in_valid && in_ready) begin
      if (in_write.atomic.valid) begin
        expected_atomic.push_back(expect_of(in_write));
        accepted_atomic++;
      end else begin
        expected_plain.push_back(in_write);
      end
    end
  end

  // Output check, and the output held while refused
  data_write_t held;
  logic held_valid = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (held_valid && (!out_valid || out_write !== held)) begin
        $error("output changed while refused");
        errors++;
      end
      held_valid <= out_valid && !out_ready;
      held <= out_write;
      if (out_valid && out_ready) begin
        if (out_write.atomic.valid) begin
          if (expected_atomic.size() == 0) begin
            $error("atomic result without a request");
            errors++;
          end else begin
            result_t expected;
            data_write_t want, seen;
            expected = expected_atomic.pop_front();
            want = expected.write;
            seen = out_write;
            if (!want.write) begin
              seen.data = want.data;
            end
            if (seen !== want || out_old_value !== expected.old_value) begin
              $error(
                  "atomic op %0d size %0d offset %0d tracker %0d: old %h new %h write %0d, want old %h new %h write %0d",
                  want.atomic.op, want.atomic.size, want.atomic.offset, want.tracker, out_old_value,
                  read_bytes(out_write.data, want.atomic.offset, 8), out_write.write,
                  expected.old_value, read_bytes(want.data, want.atomic.offset, 8), want.write);
              if (errors < 3) begin
                $display("seen %p", seen);
                $display("want %p", want);
              end
              errors++;
            end
            checked_atomic++;
          end
        end else begin
          if (expected_plain.size() == 0) begin
            $error("plain write without a request");
            errors++;
          end else begin
            data_write_t want;
            want = expected_plain.pop_front();
            if (out_write !== want) begin
              $error("plain write of tracker %0d changed on its way", want.tracker);
              errors++;
            end
            checked_plain++;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    out_ready <= ($urandom_range(1, 100) <= ready_percent);
  end

  task automatic drain();
    int unsigned wait_cycles = 0;
    while ((expected_atomic.size() != 0 || expected_plain.size() != 0) && wait_cycles < 1000) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (wait_cycles >= 1000) begin
      $error("%0d atomic and %0d plain writes never came out", expected_atomic.size(),
             expected_plain.size());
      errors++;
    end
  endtask

  // Every operation, size and offset with corner operands
  task automatic directed();
    for (int op = 0; op < 7; op++) begin
      for (int size = 0; size < 2; size++) begin
        int unsigned step = (size == 1) ? 8 : 4;
        for (int unsigned offset = 0; offset < 64; offset += step) begin
          for (int pair = 0; pair < 6; pair++) begin
            int unsigned tracker = $urandom_range(0, TRACKERS - 1);
            logic [63:0] old = corner_value();
            logic [63:0] value = corner_value();
            logic [63:0] compare = ($urandom_range(0, 1) == 1) ? old : corner_value();
            line_t line = random_line();
            line = write_bytes(line, offset, step, old);
            load_operand(tracker, {compare, value});
            send(atomic_request(tracker, atomic_op_e'(op), atomic_size_e'(size), offset, line));
          end
        end
      end
    end
    drain();
  endtask

  // Back-to-back atomics with the output always ready: one accepted every cycle, each out after
  // exactly Latency cycles
  task automatic throughput();
    int unsigned start_cycle;
    int unsigned first_out = 0;
    int unsigned outs = 0;
    int unsigned count = 32;
    int unsigned accepted_before = accepted_atomic;
    ready_percent = 100;
    repeat (4) @(posedge clk);
    for (int unsigned tracker = 0; tracker < count; tracker++) begin
      load_operand(tracker, {corner_value(), corner_value()});
    end
    repeat (2) @(posedge clk);
    fork
      begin
        for (int unsigned tracker = 0; tracker < count; tracker++) begin
          atomic_size_e size = atomic_size_e'($urandom_range(0, 1));
          in_valid <= 1'b1;
          in_write <= atomic_request(
              tracker, atomic_op_e'($urandom_range(0, 6)), size, random_offset(size), random_line()
          );
          @(posedge clk);
          if (!in_ready) begin
            $error("atomic %0d refused with the output ready", tracker);
            errors++;
          end
        end
        in_valid <= 1'b0;
      end
      begin
        start_cycle = 0;
        while (outs < count && start_cycle < count + 20) begin
          @(posedge clk);
          start_cycle++;
          if (out_valid && out_ready && out_write.atomic.valid) begin
            if (outs == 0) begin
              first_out = start_cycle;
            end
            outs++;
          end
        end
      end
    join
    if (outs != count || first_out != Latency) begin
      $error("throughput: %0d of %0d out, first after %0d cycles, want %0d", outs, count,
             first_out, Latency);
      errors++;
    end
    if (accepted_atomic - accepted_before != count) begin
      $error("throughput: %0d accepted, want %0d", accepted_atomic - accepted_before, count);
      errors++;
    end
    drain();
  endtask

  // Random mix with plain writes, failed lines, operand rewrites and a stalling output
  task automatic random_mix();
    for (int unsigned n = 0; n < RandomWrites; n++) begin
      if (n % 2000 == 0) begin
        ready_percent = $urandom_range(20, 100);
      end
      if ($urandom_range(0, 3) == 0) begin
        send(random_plain());
      end else begin
        int unsigned tracker = $urandom_range(0, TRACKERS - 1);
        atomic_size_e size = atomic_size_e'($urandom_range(0, 1));
        int unsigned offset = random_offset(size);
        data_write_t request;
        logic [63:0] old = corner_value();
        line_t line = write_bytes(random_line(), offset, size_bytes(size), old);
        if (!operand_known[tracker] || $urandom_range(0, 1) == 0) begin
          logic [63:0] compare = ($urandom_range(0, 2) == 0) ? old : corner_value();
          load_operand(tracker, {compare, corner_value()});
        end
        request = atomic_request(tracker, atomic_op_e'($urandom_range(0, 6)), size, offset, line);
        case ($urandom_range(
            0, 19
        ))
          0: request.error = 1'b1;
          1: begin
            request.atomic.protocol_error = 1'b1;
            request.write = 1'($urandom_range(0, 1));
          end
          default: ;
        endcase
        // Another tracker's operand may be written in the accepting cycle
        fork
          send(request);
          if ($urandom_range(0, 3) == 0) begin
            int unsigned other = (tracker + 1) % TRACKERS;
            load_operand(other, {corner_value(), corner_value()});
          end
        join
      end
      if ($urandom_range(0, 3) == 0) begin
        @(posedge clk);
      end
    end
    ready_percent = 100;
    drain();
  endtask

  initial begin
    operand_valid = 1'b0;
    operand_tracker = '0;
    operand = '0;
    in_valid = 1'b0;
    in_write = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      operand_known[t] = 1'b0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    directed();
    throughput();
    random_mix();

    if (errors == 0 && checked_atomic > 0 && checked_plain > 0) begin
      $display("tb_atomic: %0d atomics and %0d plain writes checked", checked_atomic,
               checked_plain);
      $display("tb_atomic PASSED");
    end else begin
      $display("tb_atomic FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $display("tb_atomic FAILED: time-out");
    $finish;
  end

endmodule
