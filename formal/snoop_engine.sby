# smn_snoop_engine closes every snoop once and never takes a late answer (two trackers, two cores)
[tasks]
prove
owed_late
owed_asked
cover

[options]
prove: mode prove
owed_late: mode prove
owed_asked: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
owed_late: abc pdr
owed_asked: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS -D SKIP_OWED_LATE -D SKIP_OWED_ASKED --top smn_snoop_engine_formal smn_pkg.sv smn_slice_pkg.sv smn_lowest_one.sv smn_rr_arb.sv smn_error_record.sv smn_tracker_offer.sv smn_snoop_engine.sv smn_snoop_engine_check.sv smn_snoop_engine_formal.sv
owed_late: read_slang -D FORMAL -D SYNTHESIS -D SKIP_OWED_ASKED --top smn_snoop_engine_formal smn_pkg.sv smn_slice_pkg.sv smn_lowest_one.sv smn_rr_arb.sv smn_error_record.sv smn_tracker_offer.sv smn_snoop_engine.sv smn_snoop_engine_check.sv smn_snoop_engine_formal.sv
owed_asked: read_slang -D FORMAL -D SYNTHESIS -D DATA_AFTER_SNP -D SKIP_OWED_LATE --top smn_snoop_engine_formal smn_pkg.sv smn_slice_pkg.sv smn_lowest_one.sv smn_rr_arb.sv smn_error_record.sv smn_tracker_offer.sv smn_snoop_engine.sv smn_snoop_engine_check.sv smn_snoop_engine_formal.sv
cover: read_slang -D FORMAL -D SYNTHESIS --top smn_snoop_engine_formal smn_pkg.sv smn_slice_pkg.sv smn_lowest_one.sv smn_rr_arb.sv smn_error_record.sv smn_tracker_offer.sv smn_snoop_engine.sv smn_snoop_engine_check.sv smn_snoop_engine_formal.sv
prep -top smn_snoop_engine_formal

[files]
../rtl/pkg/smn_pkg.sv
../rtl/pkg/smn_slice_pkg.sv
../rtl/common/smn_assert.svh
../rtl/common/smn_lowest_one.sv
../rtl/common/smn_rr_arb.sv
../rtl/slice/smn_error_record.sv
../rtl/slice/smn_tracker_offer.sv
../rtl/slice/smn_snoop_engine.sv
smn_snoop_engine_check.sv
smn_snoop_engine_formal.sv
