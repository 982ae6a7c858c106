+define+SMN_RAM_FLAT
-Irtl/common
rtl/pkg/smn_pkg.sv
rtl/pkg/smn_slice_pkg.sv
-f rtl/common/common.f
-f rtl/common/macros/macros.f
-f rtl/slice/data.f
formal/smn_fifo_check.sv
formal/smn_rr_arb_check.sv
