# smn_lock_table wakes its waiters once each, in order, after their holder leaves, and keeps one
# holder per line (three trackers, two sets)
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top smn_lock_table_formal smn_pkg.sv smn_slice_pkg.sv smn_lock_pkg.sv smn_onehot_mux.sv smn_lock_lookup.sv smn_lock_park.sv smn_lock_chain_check.sv smn_lock_table.sv smn_lock_table_check.sv smn_lock_table_formal.sv
prep -top smn_lock_table_formal

[files]
../rtl/pkg/smn_pkg.sv
../rtl/pkg/smn_slice_pkg.sv
../rtl/pkg/smn_lock_pkg.sv
../rtl/common/smn_assert.svh
../rtl/common/smn_onehot_mux.sv
../rtl/slice/smn_lock_lookup.sv
../rtl/slice/smn_lock_park.sv
../rtl/slice/smn_lock_chain_check.sv
../rtl/slice/smn_lock_table.sv
smn_lock_table_check.sv
smn_lock_table_formal.sv
