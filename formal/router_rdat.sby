# smn_router_rdat with the late joiner: no slice or agent is granted while it streams, every grant
# answers a waiting line with room, a line waiting with room is granted within 8 cycles, and a
# joiner keeps clear of the slices and agents that waited at its frame's start (3 slices, 3 agents)
[tasks]
prove full
cover cover_task

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
full: read_slang -D FORMAL -D SYNTHESIS --top smn_router_rdat_formal smn_pkg.sv smn_fifo.sv smn_router_wavefront.sv smn_router_rdat.sv smn_router_rdat_formal.sv
cover_task: read_slang -D FORMAL -D SYNTHESIS -D COVER_JOIN --top smn_router_rdat_formal smn_pkg.sv smn_fifo.sv smn_router_wavefront.sv smn_router_rdat.sv smn_router_rdat_formal.sv
prep -top smn_router_rdat_formal

[files]
../rtl/pkg/smn_pkg.sv
../rtl/common/smn_assert.svh
../rtl/common/smn_fifo.sv
../rtl/router/smn_router_wavefront.sv
../rtl/router/smn_router_rdat.sv
smn_router_rdat_formal.sv
