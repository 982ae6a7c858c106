rtl/slice/smn_lock_table.sv
rtl/slice/smn_slice_arb.sv
