# smn_monitor_errors keeps the first error, sets OVERFLOW and loses no error from its counts
# (three slices)
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 10

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -G NUM_SLICES=3 --top smn_monitor_errors_formal smn_pkg.sv smn_lowest_one.sv smn_monitor_errors.sv smn_monitor_errors_check.sv smn_monitor_errors_formal.sv
prep -top smn_monitor_errors_formal

[files]
../rtl/pkg/smn_pkg.sv
../rtl/common/smn_lowest_one.sv
../rtl/common/smn_assert.svh
../rtl/monitor/smn_monitor_errors.sv
smn_monitor_errors_check.sv
smn_monitor_errors_formal.sv
