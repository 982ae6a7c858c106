rtl/slice/smn_victim_sel.sv
rtl/slice/smn_tag_ecc_stage.sv
rtl/slice/smn_tag_pipe.sv
