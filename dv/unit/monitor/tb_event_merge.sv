// Error event merge testbench: order, bursts and the count of dropped events

module tb_event_merge;
  import smn_pkg::*;

  localparam int unsigned Sources = 5;
  localparam int unsigned Depth = 4;
  localparam int unsigned MaxMessages = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  int unsigned period = 0;
  int unsigned errors = 0;
  int unsigned test_start_errors;
  string test_name = "setup";
  int unsigned tests_failed = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= MaxMessages) begin
      $display("ERROR period %0d [%s]: %s", period, test_name, message);
    end
  endfunction

  task automatic begin_test(string name);
    test_name = name;
    test_start_errors = errors;
  endtask

  task automatic end_test();
    if (errors == test_start_errors) begin
      $display("TEST %s PASS", test_name);
    end else begin
      $display("TEST %s FAIL (%0d errors)", test_name, errors - test_start_errors);
      tests_failed++;
    end
  endtask

  error_event_t [Sources-1:0] event_in = '0;
  error_event_t event_out;
  logic lost;

  smn_event_merge #(
      .SOURCES(Sources),
      .DEPTH  (Depth)
  ) dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .event_i(event_in),
      .event_o(event_out),
      .lost_o (lost)
  );

  // ---------------------------------------------------------------------
  // Bookkeeping: every event carries its source and number in line_addr
  // ---------------------------------------------------------------------

  int unsigned sent[Sources];
  int unsigned received[Sources];
  int unsigned next_expected[Sources];
  int unsigned reported_by_units = 0;
  int unsigned dropped_seen = 0;
  int unsigned skipped = 0;
  int unsigned delivered = 0;
  int unsigned lost_pulses = 0;

  function automatic void clear_books();
    for (int unsigned source = 0; source < Sources; source++) begin
      sent[source] = 0;
      received[source] = 0;
      next_expected[source] = 0;
    end
    reported_by_units = 0;
    dropped_seen = 0;
    skipped = 0;
    delivered = 0;
    lost_pulses = 0;
  endfunction

  function automatic error_event_t make_event(int unsigned source, int unsigned number);
    error_event_t value;
    value = '0;
    value.valid = 1'b1;
    value.kind = EvDataCorrected;
    value.line_addr = line_addr_t'((source << 24) | number);
    value.set = 11'(number);
    return value;
  endfunction

  always @(posedge clk) begin : every_cycle
    if (rst_n) begin
      for (int unsigned source = 0; source < Sources; source++) begin
        if (event_in[source].valid) sent[source]++;
        reported_by_units += event_in[source].dropped;
      end
      if (^event_out === 1'bx) fail("output has unknown bits");
      dropped_seen += event_out.dropped;
      if (lost) lost_pulses++;
      if (event_out.valid) begin
        int unsigned source, number;
        source = event_out.line_addr >> 24;
        number = event_out.line_addr & 24'hFF_FFFF;
        delivered++;
        if (source >= Sources) begin
          fail($sformatf("event from unknown source %0d", source));
        end else if (number < next_expected[source]) begin
          fail($sformatf("source %0d: event %0d again or out of order", source, number));
        end else begin
          skipped += number - next_expected[source];
          next_expected[source] = number + 1;
          received[source]++;
        end
      end
    end
    period <= period + 1;
  end

  // Every event sent is delivered or counted as dropped, once
  task automatic check_books(string phase, bit expect_drops);
    int unsigned total_sent;
    repeat (Sources * Depth + 4) @(negedge clk);
    total_sent = 0;
    for (int unsigned source = 0; source < Sources; source++) begin
      total_sent += sent[source];
      if (next_expected[source] > sent[source]) begin
        fail($sformatf(
             "%s: source %0d delivered event %0d of %0d",
             phase,
             source,
             next_expected[source] - 1,
             sent[source]
             ));
      end
      skipped += sent[source] - next_expected[source];
      next_expected[source] = sent[source];
    end
    if (delivered + skipped != total_sent) begin
      fail($sformatf(
           "%s: %0d sent, %0d delivered, %0d missing", phase, total_sent, delivered, skipped));
    end
    if (dropped_seen != skipped + reported_by_units) begin
      fail($sformatf(
           "%s: %0d dropped in the merge and %0d by the units, %0d reported",
           phase,
           skipped,
           reported_by_units,
           dropped_seen
           ));
    end
    if (expect_drops && skipped == 0) fail($sformatf("%s: nothing was dropped", phase));
    if (!expect_drops && skipped != 0) fail($sformatf("%s: %0d dropped", phase, skipped));
    if ((lost_pulses != 0) != (skipped != 0)) begin
      fail($sformatf("%s: lost_o raised %0d times for %0d drops", phase, lost_pulses, skipped));
    end
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  // One source alone keeps up, because a full queue takes an event in the
  // cycle its head leaves
  task automatic test_single_burst();
    begin_test("single_source_burst");
    clear_books();
    for (int unsigned number = 0; number < 40; number++) begin
      event_in[2] = make_event(2, number);
      @(negedge clk);
    end
    event_in = '0;
    check_books("single source", 0);
    end_test();
  endtask

  // Every source in every cycle: four of five events are dropped once the
  // queues fill
  task automatic test_all_burst();
    begin_test("all_sources_burst");
    clear_books();
    for (int unsigned number = 0; number < 30; number++) begin
      for (int unsigned source = 0; source < Sources; source++) begin
        event_in[source] = make_event(source, number);
      end
      @(negedge clk);
    end
    event_in = '0;
    check_books("all sources", 1);
    for (int unsigned source = 0; source < Sources; source++) begin
      if (received[source] < Depth) begin
        fail($sformatf("source %0d delivered only %0d events", source, received[source]));
      end
    end
    end_test();
  endtask

  // Random traffic, with drops the units report themselves
  task automatic test_random();
    int unsigned number[Sources];
    begin_test("random_bursts");
    clear_books();
    foreach (number[source]) number[source] = 0;
    for (int unsigned cycle = 0; cycle < 20000; cycle++) begin
      int unsigned percent;
      percent = ((cycle / 500) % 2 == 0) ? 15 : 60;
      for (int unsigned source = 0; source < Sources; source++) begin
        error_event_t value;
        value = '0;
        if ($urandom_range(99, 0) < percent) begin
          value = make_event(source, number[source]);
          number[source]++;
        end
        if ($urandom_range(19, 0) == 0) value.dropped = 4'($urandom_range(2, 1));
        event_in[source] = value;
      end
      @(negedge clk);
    end
    event_in = '0;
    check_books("random", 1);
    end_test();
  endtask

  initial begin
    clear_books();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_single_burst();
    test_all_burst();
    test_random();

    test_name = "end";
    if (errors == 0 && tests_failed == 0) begin
      $display("tb_event_merge PASSED, %0d periods", period);
    end else begin
      $display("tb_event_merge FAILED, %0d errors", errors);
      $fatal(1, "tb_event_merge failed");
    end
    $finish;
  end

endmodule
