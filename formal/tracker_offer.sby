# smn_tracker_offer sends an entry once, never after its withdrawal, and within its wait bound
# (4 entries in two groups and 2 destinations unbounded, 8 entries in two groups and 3 destinations bounded)
[tasks]
prove
bound
cover

[options]
prove: mode prove
bound: mode bmc
bound: depth 30
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
bound: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS -G ENTRIES=4 -G GROUP=2 -G DESTS=2 --top smn_tracker_offer_formal smn_pkg.sv smn_tracker_offer.sv smn_tracker_offer_check.sv smn_tracker_offer_formal.sv
bound: read_slang -D FORMAL -D SYNTHESIS -G ENTRIES=8 -G GROUP=4 -G DESTS=3 --top smn_tracker_offer_formal smn_pkg.sv smn_tracker_offer.sv smn_tracker_offer_check.sv smn_tracker_offer_formal.sv
cover: read_slang -D FORMAL -D SYNTHESIS -G ENTRIES=4 -G GROUP=2 -G DESTS=2 --top smn_tracker_offer_formal smn_pkg.sv smn_tracker_offer.sv smn_tracker_offer_check.sv smn_tracker_offer_formal.sv
prep -top smn_tracker_offer_formal

[files]
../rtl/pkg/smn_pkg.sv
../rtl/common/smn_assert.svh
../rtl/slice/smn_tracker_offer.sv
smn_tracker_offer_check.sv
smn_tracker_offer_formal.sv
