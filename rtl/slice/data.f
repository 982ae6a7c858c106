rtl/slice/smn_resp_queue.sv
rtl/slice/smn_data_bank.sv
rtl/slice/smn_data_encode.sv
rtl/slice/smn_data_ports.sv
rtl/slice/smn_data_scrub.sv
rtl/slice/smn_data_events.sv
rtl/slice/smn_data_ctrl.sv
rtl/slice/smn_wb_axi.sv
rtl/slice/smn_atomic.sv
rtl/slice/smn_scrub_walk.sv
