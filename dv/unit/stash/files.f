-Irtl/common
rtl/pkg/smn_pkg.sv
rtl/pkg/smn_slice_pkg.sv
rtl/slice/smn_stash.sv
