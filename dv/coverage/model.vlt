`verilator_config
// cocotb drives and reads the harness signals
public_flat_rw -module "smn_tb_top" -var "*"
// The bank test counts the cycles of its cover point
public_flat_rd -module "smn_data_ctrl" -var "bank_issue"
// The write-drop test watches its cover condition
public_flat_rd -module "smn_wb_axi" -var "drop_now"
public_flat_rd -module "smn_wb_axi" -var "b_empty"
// The stash expiry test counts grants that meet a lapsing offer
public_flat_rd -module "smn_snoop_engine" -var "expired"
public_flat_rd -module "smn_snoop_engine" -var "snp_offer_pick"
public_flat_rd -module "smn_snoop_engine" -var "snp_grant_core"
public_flat_rd -module "smn_router_out" -var "missing"
