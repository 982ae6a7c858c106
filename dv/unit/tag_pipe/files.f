-Irtl/common
rtl/pkg/smn_pkg.sv
rtl/pkg/smn_slice_pkg.sv
rtl/pkg/smn_reg_pkg.sv
-f rtl/common/common.f
-f rtl/common/macros/macros.f
rtl/slice/smn_dir_decide.sv
-f rtl/slice/tag_pipe.f
