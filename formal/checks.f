formal/smn_fifo_check.sv
formal/smn_rr_arb_check.sv
formal/smn_monitor_errors_check.sv
formal/smn_lock_table_check.sv
formal/smn_router_credit_check.sv
formal/smn_router_check.sv
formal/smn_snoop_engine_check.sv
formal/smn_tracker_offer_check.sv
