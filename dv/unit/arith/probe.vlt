`verilator_config
public_flat_rd -module "rpk_arith_route" -var "fault_cmd_reg"
public_flat_rw -module "rpk_arith_route" -var "left_n_reg"
public_flat_rw -module "rpk_arith_route" -var "sel_n_reg"
public_flat_rd -module "rpk_arith_route" -var "live_reg"
