rtl/slice/smn_lock_lookup.sv
rtl/slice/smn_lock_park.sv
rtl/slice/smn_lock_chain_check.sv
rtl/slice/smn_lock_table.sv
rtl/slice/smn_arb_buffer.sv
rtl/slice/smn_arb_allowance.sv
rtl/slice/smn_slice_arb.sv
