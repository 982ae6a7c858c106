# smn_rr_arb grants one requester at a time and every steady requester within N taken grants
[tasks]
n4 prove
n5 prove
n4_cover cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
n4: read_slang -D FORMAL -D SYNTHESIS -G N=4 --top smn_rr_arb_formal smn_rr_arb.sv smn_rr_arb_check.sv smn_rr_arb_formal.sv
n5: read_slang -D FORMAL -D SYNTHESIS -G N=5 --top smn_rr_arb_formal smn_rr_arb.sv smn_rr_arb_check.sv smn_rr_arb_formal.sv
n4_cover: read_slang -D FORMAL -D SYNTHESIS -G N=4 --top smn_rr_arb_formal smn_rr_arb.sv smn_rr_arb_check.sv smn_rr_arb_formal.sv
prep -top smn_rr_arb_formal

[files]
../rtl/common/smn_rr_arb.sv
../rtl/common/smn_assert.svh
smn_rr_arb_check.sv
smn_rr_arb_formal.sv
