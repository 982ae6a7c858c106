# smn_fifo keeps order: nothing lost, duplicated or reordered (depths 3 and 4)
[tasks]
depth3 prove
depth4 prove
depth3_cover cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
depth3: read_slang -D FORMAL -D SYNTHESIS -G DEPTH=3 --top smn_fifo_formal smn_fifo.sv smn_fifo_check.sv smn_fifo_formal.sv
depth4: read_slang -D FORMAL -D SYNTHESIS -G DEPTH=4 --top smn_fifo_formal smn_fifo.sv smn_fifo_check.sv smn_fifo_formal.sv
depth3_cover: read_slang -D FORMAL -D SYNTHESIS -G DEPTH=3 --top smn_fifo_formal smn_fifo.sv smn_fifo_check.sv smn_fifo_formal.sv
prep -top smn_fifo_formal

[files]
../rtl/common/smn_fifo.sv
../rtl/common/smn_assert.svh
smn_fifo_check.sv
smn_fifo_formal.sv
