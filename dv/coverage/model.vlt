`verilator_config
// cocotb drives and reads the harness signals
public_flat_rw -module "smn_tb_top" -var "*"
// The bank test counts the cycles of its cover point
public_flat_rd -module "smn_data_ctrl" -var "bank_issue"
// The write-drop test watches its cover condition
public_flat_rd -module "smn_wb_axi" -var "drop_now"
public_flat_rd -module "smn_wb_axi" -var "b_empty"
