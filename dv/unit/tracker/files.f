-Irtl/common
-Idv/unit/tracker
rtl/pkg/smn_pkg.sv
rtl/pkg/smn_slice_pkg.sv
-f rtl/common/common.f
-f rtl/common/macros/macros.f
-f rtl/slice/tracker.f
