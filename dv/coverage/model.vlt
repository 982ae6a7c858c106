`verilator_config
// cocotb reaches the harness signals only
public_flat_rw -module "smn_tb_top" -var "*"
