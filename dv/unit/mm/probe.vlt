`verilator_config
public_flat_rd -module "rpk_mm_quot" -var "row_valid"
public_flat_rd -module "rpk_mm_quot" -var "row_ctx"
public_flat_rd -module "rpk_mm_quot" -var "q4_valid_reg"
public_flat_rd -module "rpk_mm_quot" -var "q4_ctx_reg"
public_flat_rd -module "rpk_mm_ctrl" -var "issue_valid"
public_flat_rd -module "rpk_mm" -var "pipe_valid"
public_flat_rd -module "rpk_mm" -var "pipe_ctx"
public_flat_rd -module "rpk_mm" -var "pipe_group"
public_flat_rd -module "rpk_mm" -var "pipe_last_row"
public_flat_rw -module "rpk_mm" -var "pending_reg"
public_flat_rw -module "rpk_mm_lane" -var "product_reg"
public_flat_rw -module "rpk_mm_ctrl" -var "start_count_reg"
public_flat_rw -module "rpk_mm_ctrl" -var "start_count_n_reg"
public_flat_rd -module "rpk_mm_ctrl" -var "sched_on_reg"
public_flat_rd -module "rpk_mm_ctrl" -var "busy_reg"
public_flat_rw -module "rpk_mm_ctrl" -var "next_op_reg"
public_flat_rw -module "rpk_mm_ctrl" -var "next_op_n_reg"
public_flat_rw -module "rpk_mm_ctrl" -var "row_op_reg"
public_flat_rw -module "rpk_mm_ctrl" -var "row_op_n_reg"
public_flat_rw -module "rpk_mm_ctrl" -var "op_reg"
public_flat_rw -module "rpk_mm_ctrl" -var "op_n_reg"
public_flat_rw -module "rpk_mm_ctrl" -var "next_t_mul_reg"
public_flat_rw -module "rpk_mm_ctrl" -var "next_t_mul_n_reg"
public_flat_rw -module "rpk_mm_ctrl" -var "row_t_mul_reg"
public_flat_rw -module "rpk_mm_ctrl" -var "row_t_mul_n_reg"
public_flat_rw -module "rpk_mm_ctrl" -var "t_mul_reg"
public_flat_rw -module "rpk_mm_ctrl" -var "t_mul_n_reg"
public_flat_rw -module "rpk_mm_ctrl" -var "keep_reg"
public_flat_rw -module "rpk_mm_ctrl" -var "keep_n_reg"
