rtl/slice/smn_error_record.sv
rtl/slice/smn_dir_decide.sv
rtl/slice/smn_tracker_port.sv
rtl/slice/smn_tracker_ports.sv
rtl/slice/smn_tracker_decision.sv
rtl/slice/smn_tracker_sequence.sv
rtl/slice/smn_tracker_answers.sv
rtl/slice/smn_tracker_linebuf.sv
rtl/slice/smn_tracker_offer.sv
rtl/slice/smn_tracker_rsp.sv
rtl/slice/smn_tracker_entry.sv
rtl/slice/smn_stash.sv
rtl/slice/smn_tracker.sv
rtl/slice/smn_snoop_engine.sv
