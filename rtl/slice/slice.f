rtl/slice/smn_event_merge.sv
rtl/slice/smn_slice.sv
