// Self-checking testbench of the scrub walk

`timescale 1ns / 1ps

module tb_scrub_walk;
  import smn_pkg::*;

  localparam int unsigned SETS = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic enable;
  logic [15:0] interval;
  logic step_valid;
  maint_req_t step;
  logic step_taken;

  smn_scrub_walk #(
      .SETS(SETS)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .enable_i    (enable),
      .interval_i  (interval),
      .step_valid_o(step_valid),
      .step_o      (step),
      .step_taken_i(step_taken)
  );

  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned steps = 0;
  int unsigned expect_set = 0;
  int unsigned expect_way = 0;
  int last_taken = -1;
  int unsigned take_percent = 100;

  always @(posedge clk) cycle++;

  // The walk order, the spacing of steps and the first offer after the spacing
  always @(posedge clk) begin
    if (rst_n) begin
      if (step_valid) begin
        if (!enable) begin
          $error("step offered while disabled");
          errors++;
        end
        if (step.kind != MaintScrub || 32'(step.set) != expect_set || 32'(step.way) != expect_way) begin
          $error("step set %0d way %0d kind %0d, want set %0d way %0d", step.set, step.way,
                 step.kind, expect_set, expect_way);
          errors++;
        end
        if (last_taken >= 0 && cycle - last_taken < interval + 1) begin
          $error("step %0d cycles after the last, interval %0d", cycle - last_taken, interval);
          errors++;
        end
      end else if (enable && last_taken >= 0 && cycle - last_taken >= interval + 1) begin
        $error("no step %0d cycles after the last, interval %0d", cycle - last_taken, interval);
        errors++;
      end
      if (step_valid && step_taken) begin
        last_taken = cycle;
        steps++;
        expect_way = (expect_way + 1) % Ways;
        if (expect_way == 0) expect_set = (expect_set + 1) % SETS;
      end
    end
  end

  always @(negedge clk) begin
    step_taken = step_valid && ($urandom_range(1, 100) <= take_percent);
  end

  task automatic run(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    enable = 1'b0;
    interval = '0;
    step_taken = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    run(20);
    if (steps != 0) begin
      $error("steps while disabled");
      errors++;
    end

    // Two whole walks with a step every cycle, then with gaps and a slow pipeline
    enable = 1'b1;
    run(2 * SETS * Ways + 4);
    if (steps < 2 * SETS * Ways) begin
      $error("%0d steps in two walks at interval 0", steps);
      errors++;
    end
    for (int round = 0; round < 6; round++) begin
      @(negedge clk);
      interval = 16'($urandom_range(1, 9));
      last_taken = -1;
      take_percent = (round % 2 == 0) ? 100 : 40;
      run(600);
    end

    // Disabled in the middle of a walk: no step, and the walk resumes where it stopped
    @(negedge clk);
    enable = 1'b0;
    run(50);
    @(negedge clk);
    enable = 1'b1;
    interval = 3;
    last_taken = -1;
    take_percent = 100;
    run(200);

    if (errors == 0 && steps > 3 * SETS * Ways) begin
      $display("tb_scrub_walk: %0d steps checked", steps);
      $display("tb_scrub_walk PASSED");
    end else begin
      $display("tb_scrub_walk FAILED with %0d errors, %0d steps", errors, steps);
    end
    $finish;
  end

endmodule
