rtl/pkg/smn_pkg.sv
rtl/common/smn_fifo.sv
rtl/common/smn_lowest_one.sv
rtl/common/smn_rr_arb.sv
-f rtl/router/router.f
dv/unit/router/tb_router.sv
