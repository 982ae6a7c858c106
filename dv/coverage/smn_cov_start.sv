// Start values of the harness clock and reset in the coverage model

// In this model every variable starts from a random value, the harness clock
// included, and a clock that starts low rises at time 0 when the testbench
// starts it high. That edge comes before the reset and samples the random
// state. We start the clock and the reset high instead, from a static
// initializer, so that the model sees no edge at time 0 and the testbench's
// reset arrives as a falling edge.
module smn_cov_start;

  function automatic bit start_high();
    smn_tb_top.clk = 1'b1;
    smn_tb_top.rst_n = 1'b1;
    return 1'b1;
  endfunction

  bit started = start_high();

endmodule

bind smn_tb_top smn_cov_start u_cov_start ();
