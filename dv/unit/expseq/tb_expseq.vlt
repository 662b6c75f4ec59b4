`verilator_config
public_flat_rw -module "rpk_expseq" -var "down_reg"
public_flat_rw -module "rpk_expseq" -var "bits_f_reg"
public_flat_rw -module "rpk_expseq" -var "state_n_reg"
public_flat_rw -module "rpk_validator" -var "state_n_reg"
public_flat_rw -module "rpk_expseq_run" -var "pc_reg"
public_flat_rw -module "rpk_expseq_run" -var "pc_n_reg"
public_flat_rw -module "rpk_expseq_run" -var "down_reg"
public_flat_rw -module "rpk_expseq_run" -var "up_reg"
public_flat_rw -module "rpk_expseq_run" -var "unit_reg"
public_flat_rw -module "rpk_expseq_run" -var "unit_n_reg"
public_flat_rw -module "rpk_expseq_run" -var "parity_reg"
public_flat_rw -module "rpk_expseq_run" -var "parity_n_reg"
public_flat_rw -module "rpk_expseq_run" -var "len_k_n_reg"
public_flat_rw -module "rpk_expseq_bits" -var "word_p_f_reg"
public_flat_rw -module "rpk_expseq_bits" -var "word_q_t_reg"
public_flat_rw -module "rpk_expseq_bits" -var "word_q_f_reg"
public_flat_rd -module "rpk_expseq_run" -var "code_reg"
public_flat_rd -module "rpk_expseq_run" -var "bad_reg"
public_flat_rw -module "rpk_addsub_lane" -var "port_wdata_reg"
public_flat_rw -module "rpk_addsub_lane" -var "port_we_reg"
public_flat_rw -module "rpk_addsub_lane" -var "data_reg"
public_flat_rw -module "rpk_addsub_lane" -var "data_valid_reg"
