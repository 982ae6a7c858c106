rtl/router/smn_router_credit.sv
rtl/router/smn_router_fifo2.sv
rtl/router/smn_router_req_port.sv
rtl/router/smn_router_req.sv
rtl/router/smn_router_in_fifo.sv
rtl/router/smn_router_out.sv
rtl/router/smn_router_wavefront.sv
rtl/router/smn_router_rdat.sv
rtl/router/smn_router.sv
