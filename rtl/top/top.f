rtl/top/smn_llc_top.sv
