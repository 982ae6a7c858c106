+incdir+rtl/common
rtl/pkg/smn_pkg.sv
rtl/pkg/smn_slice_pkg.sv
rtl/pkg/smn_lock_pkg.sv
rtl/pkg/smn_arb_pkg.sv
rtl/pkg/smn_reg_pkg.sv
-f rtl/common/common.f
-f rtl/slice/tag_pipe.f
-f rtl/slice/arb.f
-f rtl/slice/tracker.f
-f rtl/slice/data.f
-f rtl/slice/slice.f
-f rtl/router/router.f
-f rtl/monitor/monitor.f
-f rtl/top/top.f
