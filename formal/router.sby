# smn_router keeps each agent's requests to one slice in order, loses or makes no credit, reports
# every beat for a missing slice once, and delivers outbound messages at most once (two cores and
# the I/O port, two slices)
[tasks]
bmc full
cover full
credits credit_tasks
credits_cover credit_tasks
drops drop_tasks
drops_cover drop_tasks

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 10
credits: mode bmc
credits: depth 13
credits_cover: mode cover
credits_cover: depth 13
drops: mode bmc
drops: depth 8
drops_cover: mode cover
drops_cover: depth 8

[engines]
bmc: abc bmc3
credits: abc bmc3
cover: smtbmc yices
credits_cover: smtbmc yices
drops: abc bmc3
drops_cover: smtbmc yices

[script]
full: read_slang -D FORMAL -D SYNTHESIS -D COVER_ORDER -D COVER_OUTBOUND --top smn_router_formal smn_pkg.sv smn_lowest_one.sv smn_rr_arb.sv smn_fifo.sv smn_router_credit.sv smn_router_fifo2.sv smn_router_in_fifo.sv smn_router_out.sv smn_router_rdat.sv smn_router_wavefront.sv smn_router_req_port.sv smn_router_req.sv smn_router.sv smn_router_credit_check.sv smn_router_check.sv smn_router_formal.sv
credit_tasks: read_slang -D FORMAL -D SYNTHESIS -D CREDITS_ONLY -D OUTBOUND_IDLE -D COVER_CREDITS --top smn_router_formal smn_pkg.sv smn_lowest_one.sv smn_rr_arb.sv smn_fifo.sv smn_router_credit.sv smn_router_fifo2.sv smn_router_in_fifo.sv smn_router_out.sv smn_router_rdat.sv smn_router_wavefront.sv smn_router_req_port.sv smn_router_req.sv smn_router.sv smn_router_credit_check.sv smn_router_check.sv smn_router_formal.sv
drop_tasks: read_slang -D FORMAL -D SYNTHESIS -D CREDITS_ONLY -D OUTBOUND_IDLE -D MISSING_SLICES -D COVER_DROPS --top smn_router_formal smn_pkg.sv smn_lowest_one.sv smn_rr_arb.sv smn_fifo.sv smn_router_credit.sv smn_router_fifo2.sv smn_router_in_fifo.sv smn_router_out.sv smn_router_rdat.sv smn_router_wavefront.sv smn_router_req_port.sv smn_router_req.sv smn_router.sv smn_router_credit_check.sv smn_router_check.sv smn_router_formal.sv
prep -top smn_router_formal

[files]
../rtl/pkg/smn_pkg.sv
../rtl/common/smn_assert.svh
../rtl/common/smn_lowest_one.sv
../rtl/common/smn_rr_arb.sv
../rtl/common/smn_fifo.sv
../rtl/router/smn_router_credit.sv
../rtl/router/smn_router_fifo2.sv
../rtl/router/smn_router_in_fifo.sv
../rtl/router/smn_router_out.sv
../rtl/router/smn_router_rdat.sv
../rtl/router/smn_router_wavefront.sv
../rtl/router/smn_router_req_port.sv
../rtl/router/smn_router_req.sv
../rtl/router/smn_router.sv
smn_router_credit_check.sv
smn_router_check.sv
smn_router_formal.sv
