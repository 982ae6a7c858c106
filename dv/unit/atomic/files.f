+define+SMN_RAM_FLAT
-Irtl/common
rtl/pkg/smn_pkg.sv
rtl/pkg/smn_slice_pkg.sv
-f rtl/common/common.f
-f rtl/common/macros/macros.f
rtl/slice/smn_atomic.sv
