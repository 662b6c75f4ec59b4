`verilator_config
public_flat_rw -module "rpk_validator" -var "state_reg"
public_flat_rw -module "rpk_validator" -var "state_n_reg"
public_flat_rw -module "rpk_expseq" -var "state_reg"
public_flat_rw -module "rpk_expseq" -var "state_n_reg"
public_flat_rw -module "rpk_desc" -var "state_n_reg"
public_flat_rw -module "rpk_eccseq" -var "state_reg"
public_flat_rw -module "rpk_eccseq" -var "state_n_reg"
public_flat_rw -module "rpk_expseq" -var "job_clean_reg"
