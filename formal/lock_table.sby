# smn_lock_table wakes its waiters once each, in order, after their holder leaves, and keeps one
# head per line (three trackers, two sets, hits, misses, way waits and writeback entries)
[tasks]
bmc
cover
order
order_cover
ways
ways_cover

[options]
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 8
order: mode bmc
order: depth 12
order_cover: mode cover
order_cover: depth 12
ways: mode bmc
ways: depth 12
ways_cover: mode cover
ways_cover: depth 12

[engines]
bmc: abc bmc3
order: abc bmc3
ways: abc bmc3
cover: smtbmc yices
order_cover: smtbmc yices
ways_cover: smtbmc yices

[script]
bmc: read_slang -D FORMAL -D SYNTHESIS --top smn_lock_table_formal smn_pkg.sv smn_slice_pkg.sv smn_lock_pkg.sv smn_onehot_mux.sv smn_lock_lookup.sv smn_lock_park.sv smn_lock_chain_check.sv smn_lock_table.sv smn_lock_table_check.sv smn_lock_table_formal.sv
cover: read_slang -D FORMAL -D SYNTHESIS --top smn_lock_table_formal smn_pkg.sv smn_slice_pkg.sv smn_lock_pkg.sv smn_onehot_mux.sv smn_lock_lookup.sv smn_lock_park.sv smn_lock_chain_check.sv smn_lock_table.sv smn_lock_table_check.sv smn_lock_table_formal.sv
order: read_slang -D FORMAL -D SYNTHESIS -D HITS_ONLY --top smn_lock_table_formal smn_pkg.sv smn_slice_pkg.sv smn_lock_pkg.sv smn_onehot_mux.sv smn_lock_lookup.sv smn_lock_park.sv smn_lock_chain_check.sv smn_lock_table.sv smn_lock_table_check.sv smn_lock_table_formal.sv
order_cover: read_slang -D FORMAL -D SYNTHESIS -D HITS_ONLY --top smn_lock_table_formal smn_pkg.sv smn_slice_pkg.sv smn_lock_pkg.sv smn_onehot_mux.sv smn_lock_lookup.sv smn_lock_park.sv smn_lock_chain_check.sv smn_lock_table.sv smn_lock_table_check.sv smn_lock_table_formal.sv
ways: read_slang -D FORMAL -D SYNTHESIS -D ONE_SET --top smn_lock_table_formal smn_pkg.sv smn_slice_pkg.sv smn_lock_pkg.sv smn_onehot_mux.sv smn_lock_lookup.sv smn_lock_park.sv smn_lock_chain_check.sv smn_lock_table.sv smn_lock_table_check.sv smn_lock_table_formal.sv
ways_cover: read_slang -D FORMAL -D SYNTHESIS -D ONE_SET --top smn_lock_table_formal smn_pkg.sv smn_slice_pkg.sv smn_lock_pkg.sv smn_onehot_mux.sv smn_lock_lookup.sv smn_lock_park.sv smn_lock_chain_check.sv smn_lock_table.sv smn_lock_table_check.sv smn_lock_table_formal.sv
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
