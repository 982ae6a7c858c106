# smn_tracker_entry releases its line within the bound H of the specification (one tracker, answers within 3 cycles)
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 110
cover: mode cover
cover: depth 40

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top smn_tracker_entry_formal smn_pkg.sv smn_slice_pkg.sv smn_dir_decide.sv smn_tracker_decision.sv smn_tracker_sequence.sv smn_tracker_entry.sv smn_tracker_entry_check.sv smn_tracker_entry_formal.sv
prep -top smn_tracker_entry_formal

[files]
../rtl/pkg/smn_pkg.sv
../rtl/pkg/smn_slice_pkg.sv
../rtl/common/smn_assert.svh
../rtl/slice/smn_dir_decide.sv
../rtl/slice/smn_tracker_decision.sv
../rtl/slice/smn_tracker_sequence.sv
../rtl/slice/smn_tracker_entry.sv
smn_tracker_entry_check.sv
smn_tracker_entry_formal.sv
