`verilator_config

// fault monitor rails and the key port, for the tests of dv/top/tests_rules_zeroize.cpp on the fault build
public_flat_rw -module "rpk_fault_mon" -var "alarm_reg"
public_flat_rw -module "rpk_fault_mon" -var "alarm_n_reg"
public_flat_rw -module "rpk_fault_mon" -var "cause_reg"
public_flat_rw -module "rpk_fault_mon" -var "cause_n_reg"
public_flat_rw -module "rpk_fault_mon" -var "hold_reg"
public_flat_rw -module "rpk_fault_mon" -var "hold_n_reg"
public_flat_rw -module "rpk_fault_mon" -var "zeroize_reg"
public_flat_rw -module "rpk_fault_mon" -var "zeroize_n_reg"
public_flat_rw -module "rpk_top" -var "s_key_ready"
