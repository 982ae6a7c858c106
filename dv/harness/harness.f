dv/harness/smn_tb_top.sv
