formal/smn_fifo_check.sv
formal/smn_rr_arb_check.sv
formal/smn_monitor_errors_check.sv
