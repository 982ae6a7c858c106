rtl/slice/smn_victim_sel.sv
rtl/slice/smn_tag_ecc_stage.sv
rtl/slice/smn_tag_banks.sv
rtl/slice/smn_tag_error_report.sv
rtl/slice/smn_tag_write.sv
rtl/slice/smn_tag_pipe.sv
