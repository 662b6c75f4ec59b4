`verilator_config

// A name that the fault harness or a list under dv/tests/cases reads or writes must be listed here, or
// its test fails because the name does not resolve in the built model.

// top ports
public_flat_rw -module "rpk_top" -var "alarm"
public_flat_rw -module "rpk_top" -var "alarm_cause"

// multipliers
public_flat_rw -module "rpk_mm" -var "acc_carry_reg"
public_flat_rw -module "rpk_mm" -var "acc_sum_reg"
public_flat_rw -module "rpk_mm" -var "mem_en_reg"
public_flat_rw -module "rpk_mm" -var "op_t_high_reg"
public_flat_rw -module "rpk_mm" -var "op_t_lane1_high_reg"
public_flat_rw -module "rpk_mm" -var "op_t_lane1_quarter1_reg"
public_flat_rw -module "rpk_mm" -var "op_t_lane1_quarter3_reg"
public_flat_rw -module "rpk_mm" -var "op_t_lane1_reg"
public_flat_rw -module "rpk_mm" -var "op_t_lane2_high_reg"
public_flat_rw -module "rpk_mm" -var "op_t_lane2_quarter1_reg"
public_flat_rw -module "rpk_mm" -var "op_t_lane2_quarter3_reg"
public_flat_rw -module "rpk_mm" -var "op_t_lane2_reg"
public_flat_rw -module "rpk_mm" -var "op_t_lane3_high_reg"
public_flat_rw -module "rpk_mm" -var "op_t_lane3_quarter1_reg"
public_flat_rw -module "rpk_mm" -var "op_t_lane3_quarter3_reg"
public_flat_rw -module "rpk_mm" -var "op_t_lane3_reg"
public_flat_rw -module "rpk_mm" -var "op_t_quarter1_reg"
public_flat_rw -module "rpk_mm" -var "op_t_quarter3_reg"
public_flat_rw -module "rpk_mm" -var "op_t_reg"
public_flat_rw -module "rpk_mm" -var "op_x_high_reg"
public_flat_rw -module "rpk_mm" -var "op_x_lane1_high_reg"
public_flat_rw -module "rpk_mm" -var "op_x_lane1_quarter1_reg"
public_flat_rw -module "rpk_mm" -var "op_x_lane1_quarter3_reg"
public_flat_rw -module "rpk_mm" -var "op_x_lane1_reg"
public_flat_rw -module "rpk_mm" -var "op_x_lane2_high_reg"
public_flat_rw -module "rpk_mm" -var "op_x_lane2_quarter1_reg"
public_flat_rw -module "rpk_mm" -var "op_x_lane2_quarter3_reg"
public_flat_rw -module "rpk_mm" -var "op_x_lane2_reg"
public_flat_rw -module "rpk_mm" -var "op_x_lane3_high_reg"
public_flat_rw -module "rpk_mm" -var "op_x_lane3_quarter1_reg"
public_flat_rw -module "rpk_mm" -var "op_x_lane3_quarter3_reg"
public_flat_rw -module "rpk_mm" -var "op_x_lane3_reg"
public_flat_rw -module "rpk_mm" -var "op_x_quarter1_reg"
public_flat_rw -module "rpk_mm" -var "op_x_quarter3_reg"
public_flat_rw -module "rpk_mm" -var "op_x_reg"
public_flat_rw -module "rpk_mm" -var "op_y_high_reg"
public_flat_rw -module "rpk_mm" -var "op_y_quarter1_reg"
public_flat_rw -module "rpk_mm" -var "op_y_quarter3_reg"
public_flat_rw -module "rpk_mm" -var "op_y_reg"
public_flat_rw -module "rpk_mm" -var "pending_reg"
public_flat_rw -module "rpk_mm" -var "pipe_valid"
public_flat_rw -module "rpk_mm_accum" -var "sum_a_reg"
public_flat_rw -module "rpk_mm_accum" -var "write_a"
public_flat_rw -module "rpk_mm_lane" -var "product_reg"
public_flat_rw -module "rpk_mm_quot" -var "q1_ctx_reg"
public_flat_rw -module "rpk_mm_quot" -var "q1_valid_reg"
public_flat_rw -module "rpk_mm_store" -var "word_reg"
public_flat_rw -module "rpk_mm_store" -var "words"
public_flat_rw -module "rpk_wordmac" -var "carry_word_reg"
public_flat_rw -module "rpk_wordmac" -var "valid_reg"

// exponent sequencer
public_flat_rw -module "rpk_expseq" -var "bits_f_reg"
public_flat_rw -module "rpk_expseq" -var "state_n_reg"
public_flat_rw -module "rpk_expseq" -var "up_reg"
public_flat_rw -module "rpk_expseq_run" -var "busy_reg"
public_flat_rw -module "rpk_expseq_run" -var "code_reg"
public_flat_rw -module "rpk_expseq_run" -var "d_reg"
public_flat_rw -module "rpk_expseq_run" -var "m_reg"
public_flat_rw -module "rpk_expseq_run" -var "op_reg"
public_flat_rw -module "rpk_expseq_run" -var "pc_reg"
public_flat_rw -module "rpk_expseq_run" -var "sel_reg"
public_flat_rw -module "rpk_expseq_run" -var "skip_reg"
public_flat_rw -module "rpk_expseq_run" -var "swap_reg"
public_flat_rw -module "rpk_expseq_run" -var "unit_n_reg"
public_flat_rw -module "rpk_expseq_run" -var "unit_reg"
public_flat_rw -module "rpk_expseq_run" -var "fetch"
public_flat_rw -module "rpk_expseq_run" -var "lane_chk_reg"

// program table of the exponent sequencer, forced for one cycle
public_flat_rw -module "rpk_expseq_prog" -var "pc"
public_flat_rw -module "rpk_expseq_prog" -var "row"
forceable -module "rpk_expseq_prog" -var "pc"
forceable -module "rpk_expseq_prog" -var "row"

// ECC sequencer and field register file
public_flat_rw -module "rpk_eccseq" -var "busy_reg"
public_flat_rw -module "rpk_eccseq" -var "cmd_a"
public_flat_rw -module "rpk_eccseq" -var "cmd_b"
public_flat_rw -module "rpk_eccseq" -var "cmd_d"
public_flat_rw -module "rpk_eccseq" -var "cmd_imm"
public_flat_rw -module "rpk_eccseq" -var "cmd_m"
public_flat_rw -module "rpk_eccseq" -var "cmd_n"
public_flat_rw -module "rpk_eccseq" -var "cmd_op"
public_flat_rw -module "rpk_eccseq" -var "cmd_sel"
public_flat_rw -module "rpk_eccseq" -var "cmd_unit"
public_flat_rw -module "rpk_eccseq" -var "cmd_valid"
public_flat_rw -module "rpk_eccseq" -var "cmd_yone"
public_flat_rw -module "rpk_eccseq" -var "due_new_n_reg"
public_flat_rw -module "rpk_eccseq" -var "due_new_reg"
public_flat_rw -module "rpk_eccseq" -var "due_old_n_reg"
public_flat_rw -module "rpk_eccseq" -var "due_old_reg"
public_flat_rw -module "rpk_eccseq" -var "frf_a"
public_flat_rw -module "rpk_eccseq" -var "frf_addr"
public_flat_rw -module "rpk_eccseq" -var "frf_b"
public_flat_rw -module "rpk_eccseq" -var "frf_d"
public_flat_rw -module "rpk_eccseq" -var "frf_k"
public_flat_rw -module "rpk_eccseq" -var "frf_m"
public_flat_rw -module "rpk_eccseq" -var "frf_mm"
public_flat_rw -module "rpk_eccseq" -var "frf_op"
public_flat_rw -module "rpk_eccseq" -var "frf_q"
public_flat_rw -module "rpk_eccseq" -var "frf_sel"
public_flat_rw -module "rpk_eccseq" -var "frf_unit"
public_flat_rw -module "rpk_eccseq" -var "frf_valid"
public_flat_rw -module "rpk_eccseq" -var "ir_reg"
public_flat_rw -module "rpk_eccseq" -var "len_k_reg"
public_flat_rw -module "rpk_eccseq" -var "len_k_n_reg"
public_flat_rw -module "rpk_eccseq" -var "len_m_reg"
public_flat_rw -module "rpk_eccseq" -var "pair_n_reg"
public_flat_rw -module "rpk_eccseq" -var "probe_reg"
public_flat_rw -module "rpk_eccseq" -var "state_n_reg"
public_flat_rw -module "rpk_eccseq" -var "up_reg"
public_flat_rw -module "rpk_eccseq_bits" -var "used_reg"
public_flat_rw -module "rpk_eccseq_bits" -var "word_f_reg"
public_flat_rw -module "rpk_eccseq_bits" -var "word_t_reg"
public_flat_rw -module "rpk_eccseq_codes" -var "sign_reg"
public_flat_rw -module "rpk_ecc_frf_cap" -var "a_n_reg"
public_flat_rw -module "rpk_ecc_frf_cap" -var "a_reg"
public_flat_rw -module "rpk_ecc_frf_cap" -var "b_n_reg"
public_flat_rw -module "rpk_ecc_frf_cap" -var "en_reg"
public_flat_rw -module "rpk_ecc_frf_cap" -var "head_n_reg"
public_flat_rw -module "rpk_ecc_frf_cap" -var "head_reg"
public_flat_rw -module "rpk_ecc_frf_cap" -var "live_n_reg"
public_flat_rw -module "rpk_ecc_frf_store" -var "value_reg"
public_flat_rw -module "rpk_ecc_frf_xfer" -var "buf_reg"

// key store
public_flat_rw -module "rpk_keystore" -var "lost_n_reg"
public_flat_rw -module "rpk_keystore" -var "lost_reg"
public_flat_rw -module "rpk_keystore" -var "pair_bad_n_reg"
public_flat_rw -module "rpk_keystore" -var "sel_reg"
public_flat_rw -module "rpk_keystore_mem" -var "active_reg"
public_flat_rw -module "rpk_keystore_mem" -var "rd_data_reg"
public_flat_rw -module "rpk_keystore_mem" -var "yield_reg"
public_flat_rw -module "fakeram7_2048x39" -var "mem"
public_flat_rw -module "fakeram7_2048x39" -var "rd_out"

// operand memory and entropy
public_flat_rw -module "rpk_opmem" -var "a_rdata_reg"
public_flat_rw -module "rpk_opmem" -var "a_read_bank_reg"
public_flat_rw -module "rpk_opmem" -var "a_read_reg"
public_flat_rw -module "rpk_opmem" -var "d_rcode_reg"
public_flat_rw -module "rpk_opmem" -var "d_read_bank_reg"
public_flat_rw -module "rpk_opmem" -var "d_read_reg"
public_flat_rw -module "rpk_opmem" -var "k_rdata_reg"
public_flat_rw -module "rpk_entropy" -var "last_word_reg"

// job control, descriptors and registers
public_flat_rw -module "rpk_job_fill" -var "cmd_reg"
public_flat_rw -module "rpk_job_drain" -var "cmd_reg"
public_flat_rw -module "rpk_job_ctrl" -var "active_bank_n_reg"
public_flat_rw -module "rpk_job_ctrl" -var "active_bank_reg"
public_flat_rw -module "rpk_job_ctrl" -var "claim_ptr_n_reg"
public_flat_rw -module "rpk_job_ctrl" -var "claim_ptr_reg"
public_flat_rw -module "rpk_job_ctrl" -var "exec_n_reg"
public_flat_rw -module "rpk_job_ctrl" -var "exec_reg"
public_flat_rw -module "rpk_job_ctrl" -var "head_n_reg"
public_flat_rw -module "rpk_job_ctrl" -var "head_reg"
public_flat_rw -module "rpk_job_ctrl" -var "head_t_reg"
public_flat_rw -module "rpk_job_ctrl" -var "turn_n_reg"
public_flat_rw -module "rpk_job_ctrl" -var "turn_reg"
public_flat_rw -module "rpk_job_ctrl" -var "turn_t_reg"
public_flat_rw -module "rpk_job_table" -var "bank_n_reg"
public_flat_rw -module "rpk_job_table" -var "bank_reg"
public_flat_rw -module "rpk_job_table" -var "code_n_reg"
public_flat_rw -module "rpk_job_table" -var "code_reg"
public_flat_rw -module "rpk_job_table" -var "has_bank_n_reg"
public_flat_rw -module "rpk_job_table" -var "has_bank_reg"
public_flat_rw -module "rpk_job_table" -var "state_reg"
public_flat_rw -module "rpk_job_table" -var "aborted_n_reg"
public_flat_rw -module "rpk_job_table" -var "aborted_reg"
public_flat_rw -module "rpk_job_table" -var "dst_live_n_reg"
public_flat_rw -module "rpk_job_table" -var "dst_live_reg"
public_flat_rw -module "rpk_job_table" -var "ent_err_n_reg"
public_flat_rw -module "rpk_job_table" -var "ent_err_reg"
public_flat_rw -module "rpk_job_table" -var "ent_fail_n_reg"
public_flat_rw -module "rpk_job_table" -var "ent_fail_reg"
public_flat_rw -module "rpk_job_table" -var "ent_used_n_reg"
public_flat_rw -module "rpk_job_table" -var "ent_used_reg"
public_flat_rw -module "rpk_job_table" -var "key_err_n_reg"
public_flat_rw -module "rpk_job_table" -var "key_err_reg"
public_flat_rw -module "rpk_job_table" -var "poison_n_reg"
public_flat_rw -module "rpk_job_table" -var "poison_reg"
public_flat_rw -module "rpk_job_table" -var "val_err_n_reg"
public_flat_rw -module "rpk_job_table" -var "val_err_reg"
public_flat_rw -module "rpk_job_fill" -var "err_n_reg"
public_flat_rw -module "rpk_job_fill" -var "err_reg"
public_flat_rw -module "rpk_job_fill" -var "hold_n_reg"
public_flat_rw -module "rpk_job_fill" -var "hold_reg"
public_flat_rw -module "rpk_job_fill" -var "hold_slot_n_reg"
public_flat_rw -module "rpk_job_fill" -var "hold_slot_reg"
public_flat_rw -module "rpk_job_drain" -var "bad_n_reg"
public_flat_rw -module "rpk_job_drain" -var "bad_reg"
public_flat_rw -module "rpk_job_drain" -var "early_n_reg"
public_flat_rw -module "rpk_job_drain" -var "early_reg"
public_flat_rw -module "rpk_job_drain" -var "hold_n_reg"
public_flat_rw -module "rpk_job_drain" -var "hold_reg"
public_flat_rw -module "rpk_job_drain" -var "hold_slot_n_reg"
public_flat_rw -module "rpk_job_drain" -var "hold_slot_reg"
public_flat_rw -module "rpk_job_drain" -var "issued_n_reg"
public_flat_rw -module "rpk_job_drain" -var "issued_reg"
public_flat_rw -module "rpk_job_drain" -var "issued_t_reg"
public_flat_rw -module "rpk_job_drain" -var "redo_n_reg"
public_flat_rw -module "rpk_job_drain" -var "redo_reg"
public_flat_rw -module "rpk_job_ctrl" -var "abort_cleared_n_reg"
public_flat_rw -module "rpk_job_ctrl" -var "abort_cleared_reg"
public_flat_rw -module "rpk_job_ctrl" -var "resume_n_reg"
public_flat_rw -module "rpk_job_ctrl" -var "resume_reg"
public_flat_rw -module "rpk_job_record" -var "class_n_reg"
public_flat_rw -module "rpk_job_record" -var "class_reg"
public_flat_rw -module "rpk_job_record" -var "inline_n_reg"
public_flat_rw -module "rpk_job_record" -var "inline_reg"
public_flat_rw -module "rpk_job_record" -var "irq_n_reg"
public_flat_rw -module "rpk_job_record" -var "irq_reg"
public_flat_rw -module "rpk_job_record" -var "irq_t_reg"
public_flat_rw -module "rpk_job_record" -var "key_slot_n_reg"
public_flat_rw -module "rpk_job_record" -var "key_slot_reg"
public_flat_rw -module "rpk_job_record" -var "opcode_n_reg"
public_flat_rw -module "rpk_job_record" -var "opcode_reg"
public_flat_rw -module "rpk_job_record" -var "ring_n_reg"
public_flat_rw -module "rpk_job_record" -var "ring_reg"
public_flat_rw -module "rpk_job_record" -var "ring_t_reg"
public_flat_rw -module "rpk_job_record" -var "seq_n_reg"
public_flat_rw -module "rpk_job_record" -var "seq_reg"
public_flat_rw -module "rpk_job_record" -var "seq_t_reg"
public_flat_rw -module "rpk_job_record" -var "tag_n_reg"
public_flat_rw -module "rpk_job_record" -var "tag_reg"
public_flat_rw -module "rpk_job_record" -var "tag_t_reg"
public_flat_rw -module "rpk_job_banks" -var "active_bank_n_reg"
public_flat_rw -module "rpk_job_banks" -var "active_bank_reg"
public_flat_rw -module "rpk_job_banks" -var "active_n_reg"
public_flat_rw -module "rpk_job_banks" -var "active_reg"
public_flat_rw -module "rpk_job_banks" -var "busy_n_reg"
public_flat_rw -module "rpk_job_banks" -var "busy_reg"
public_flat_rw -module "rpk_job_banks" -var "dirty_n_reg"
public_flat_rw -module "rpk_job_banks" -var "dirty_reg"
public_flat_rw -module "rpk_job_banks" -var "last_n_reg"
public_flat_rw -module "rpk_job_banks" -var "last_reg"
public_flat_rw -module "rpk_desc" -var "state_n_reg"
public_flat_rw -module "rpk_regs" -var "base_par_reg"

// DMA data path and beat FIFOs
public_flat_rw -module "rpk_dma_rd" -var "out_count_reg"
public_flat_rw -module "rpk_dma_rd" -var "pk_carry_reg"
public_flat_rw -module "rpk_dma_rd" -var "pk_data_reg"
public_flat_rw -module "rpk_dma_wr" -var "rb_beats_reg"
public_flat_rw -module "rpk_dma_wr" -var "rb_gate_reg"
public_flat_rw -module "rpk_dma_wr" -var "rb_keep_reg"
public_flat_rw -module "rpk_dma_wr" -var "rc_addr_reg"
public_flat_rw -module "rpk_dma_wr" -var "rc_bank_reg"
public_flat_rw -module "rpk_dma_wr" -var "rc_index_reg"
public_flat_rw -module "rpk_dma_wr_data" -var "int_sticky_n_reg"
public_flat_rw -module "rpk_dma_wr_data" -var "kill_sticky_n_reg"
public_flat_rw -module "rpk_dma_wr_data" -var "w_code_0_reg"
public_flat_rw -module "rpk_dma_wr_data" -var "w_code_1_reg"
public_flat_rw -module "rpk_dma_wr_data" -var "w_code_2_reg"
public_flat_rw -module "rpk_dma_opm_arb" -var "addr_reg"
public_flat_rw -module "rpk_dma_opm_arb" -var "en_reg"
public_flat_rw -module "rpk_fifo" -var "count_reg"
public_flat_rw -module "rpk_fifo" -var "mem_reg"
public_flat_rw -module "rpk_fifo" -var "rd_ptr_reg"
public_flat_rw -module "rpk_fifo" -var "count_n_reg"
public_flat_rw -module "rpk_fifo" -var "count_t_reg"
public_flat_rw -module "rpk_fifo" -var "wr_ptr_reg"
public_flat_rw -module "rpk_fifo" -var "wr_ptr_n_reg"
public_flat_rw -module "rpk_fifo" -var "wr_ptr_t_reg"
public_flat_rw -module "rpk_fifo" -var "rd_ptr_n_reg"
public_flat_rw -module "rpk_fifo" -var "rd_ptr_t_reg"

// write path control and marks
public_flat_rw -module "rpk_dma_wr" -var "aw_len_reg"
public_flat_rw -module "rpk_dma_wr" -var "aw_valid_reg"
public_flat_rw -module "rpk_dma_wr" -var "cmd_first_reg"
public_flat_rw -module "rpk_dma_wr" -var "cmd_valid_reg"
public_flat_rw -module "rpk_dma_wr" -var "wrr_valid_reg"
public_flat_rw -module "rpk_dma_wr" -var "b_bus_reg"

// write path addresses, rings, tags and response codes
public_flat_rw -module "rpk_dma_wr" -var "cmd_addr_reg"
public_flat_rw -module "rpk_dma_wr" -var "cmd_addr_n_reg"
public_flat_rw -module "rpk_dma_wr" -var "cmd_ring_reg"
public_flat_rw -module "rpk_dma_wr" -var "cmd_tag_reg"
public_flat_rw -module "rpk_dma_wr" -var "aw_addr_reg"
public_flat_rw -module "rpk_dma_wr" -var "aw_addr_t_reg"
public_flat_rw -module "rpk_dma_wr" -var "aw_tag_reg"
public_flat_rw -module "rpk_dma_wr" -var "wrr_err_reg"
public_flat_rw -module "rpk_dma_wr" -var "wrr_tag_reg"
public_flat_rw -module "rpk_dma_wr" -var "wrr_tag_n_reg"
public_flat_rw -module "rpk_dma_wr" -var "rb_burst_first_reg"
public_flat_rw -module "rpk_dma_wr" -var "rb_slot_reg"
public_flat_rw -module "rpk_dma_wr" -var "rb_valid_reg"
public_flat_rw -module "rpk_dma_wr_data" -var "dl_second_reg"
public_flat_rw -module "rpk_dma_wr_data" -var "dl_valid_reg"
public_flat_rw -module "rpk_dma_wr_data" -var "w_last_reg"
public_flat_rw -module "rpk_dma_wr_data" -var "w_valid_reg"

// flush hold and its complement
public_flat_rw -module "rpk_dma" -var "hold_reg"
public_flat_rw -module "rpk_dma" -var "hold_n_reg"

// read path control, marks, addresses, tags and response
public_flat_rw -module "rpk_dma_rd" -var "cmd_valid_reg"
public_flat_rw -module "rpk_dma_rd" -var "ar_valid_reg"
public_flat_rw -module "rpk_dma_rd" -var "first_beat_reg"
public_flat_rw -module "rpk_dma_rd" -var "pk_valid_reg"
public_flat_rw -module "rpk_dma_rd" -var "pk_phase_reg"
public_flat_rw -module "rpk_dma_rd" -var "rdr_valid_reg"
public_flat_rw -module "rpk_dma_rd" -var "rdd_valid_reg"
public_flat_rw -module "rpk_dma_rd" -var "cmd_first_reg"
public_flat_rw -module "rpk_dma_rd" -var "ar_first_reg"
public_flat_rw -module "rpk_dma_rd" -var "pk_token_reg"
public_flat_rw -module "rpk_dma_rd" -var "pk_desc_reg"
public_flat_rw -module "rpk_dma_rd" -var "cmd_addr_reg"
public_flat_rw -module "rpk_dma_rd" -var "cmd_ring_reg"
public_flat_rw -module "rpk_dma_rd" -var "cmd_tag_reg"
public_flat_rw -module "rpk_dma_rd" -var "ar_addr_reg"
public_flat_rw -module "rpk_dma_rd" -var "ar_len_reg"
public_flat_rw -module "rpk_dma_rd" -var "ar_tag_reg"
public_flat_rw -module "rpk_dma_rd" -var "pk_code_reg"
public_flat_rw -module "rpk_dma_rd" -var "pk_tag_reg"
public_flat_rw -module "rpk_dma_rd" -var "rdr_err_reg"
public_flat_rw -module "rpk_dma_rd" -var "rdr_tag_reg"

// multiplier pipeline marks and start count
public_flat_rw -module "rpk_mm" -var "pipe_group"
public_flat_rw -module "rpk_mm" -var "pipe_last_row"
public_flat_rw -module "rpk_mm_ctrl" -var "start_count_reg"
public_flat_rw -module "rpk_mm_ctrl" -var "start_count_n_reg"

// multiplier operation and write-back cycle, each with its complement, and the row and tail states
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
public_flat_rw -module "rpk_mm_ctrl" -var "sched_on_reg"
public_flat_rw -module "rpk_mm_ctrl" -var "busy_reg"

// modular arithmetic lane
public_flat_rw -module "rpk_addsub_lane" -var "port_wdata_reg"
public_flat_rw -module "rpk_addsub_lane" -var "port_we_reg"
public_flat_rw -module "rpk_addsub_lane" -var "s_carry_reg"
public_flat_rw -module "rpk_addsub_lane" -var "s_buf"
public_flat_rw -module "rpk_addsub_lane" -var "t_buf"

// command fields, packer and reader field state of the DMA, and the engine abort register
public_flat_rw -module "rpk_dma_rd" -var "cmd_bytes_reg"
public_flat_rw -module "rpk_dma_rd" -var "cmd_word_reg"
public_flat_rw -module "rpk_dma_rd" -var "cmd_bank_reg"
public_flat_rw -module "rpk_dma_rd" -var "cmd_le_reg"
public_flat_rw -module "rpk_dma_rd" -var "cmd_desc_reg"
public_flat_rw -module "rpk_dma_rd" -var "cmd_base_reg"
public_flat_rw -module "rpk_dma_rd" -var "cs_addr_reg"
public_flat_rw -module "rpk_dma_rd" -var "cs_index_reg"
public_flat_rw -module "rpk_dma_rd" -var "cs_words_reg"
public_flat_rw -module "rpk_dma_rd" -var "cs_bank_reg"
public_flat_rw -module "rpk_dma_rd" -var "cs_le_reg"
public_flat_rw -module "rpk_dma_rd" -var "cs_rem_reg"
public_flat_rw -module "rpk_dma_rd" -var "cs_err_reg"
public_flat_rw -module "rpk_dma_rd" -var "cs_flushed_reg"
public_flat_rw -module "rpk_dma_rd" -var "pk_err_reg"
public_flat_rw -module "rpk_dma_rd" -var "pk_flushed_reg"
public_flat_rw -module "rpk_dma_wr" -var "cmd_bytes_reg"
public_flat_rw -module "rpk_dma_wr" -var "cmd_word_reg"
public_flat_rw -module "rpk_dma_wr" -var "cmd_bank_reg"
public_flat_rw -module "rpk_dma_wr" -var "cmd_le_reg"
public_flat_rw -module "rpk_dma_wr" -var "cmd_base_reg"
public_flat_rw -module "rpk_regs" -var "engine_abort_reg"
public_flat_rw -module "rpk_dma_rd" -var "cmd_limit_n_reg"
public_flat_rw -module "rpk_dma_rd" -var "cmd_bytes_t_reg"
public_flat_rw -module "rpk_dma_rd" -var "cs_addr_n_reg"
public_flat_rw -module "rpk_dma_rd" -var "cs_err_t_reg"
public_flat_rw -module "rpk_dma_wr" -var "cmd_word_n_reg"
public_flat_rw -module "rpk_dma_wr" -var "rc_left_reg"
public_flat_rw -module "rpk_dma_wr" -var "rc_left_t_reg"

// records, kinds, page counts, edge counts and voted counters of the DMA, and the response counts of the fill and the drain
public_flat_rw -module "rpk_dma_wr" -var "cmd_record_reg"
public_flat_rw -module "rpk_dma_wr" -var "rb_record_reg"
public_flat_rw -module "rpk_dma_wr" -var "rb_kind_reg"
public_flat_rw -module "rpk_dma_wr" -var "cmd_kind_reg"
public_flat_rw -module "rpk_dma_wr" -var "cmd_pages_reg"
public_flat_rw -module "rpk_dma_wr" -var "cmd_edge_reg"
public_flat_rw -module "rpk_dma_wr" -var "cmd_page_up_reg"
public_flat_rw -module "rpk_dma_rd" -var "cmd_pages_reg"
public_flat_rw -module "rpk_dma_rd" -var "cmd_edge_reg"
public_flat_rw -module "rpk_dma_wr" -var "cmd_beats_reg"
public_flat_rw -module "rpk_dma_wr" -var "cmd_bursts_reg"
public_flat_rw -module "rpk_dma_wr" -var "out_count_reg"
public_flat_rw -module "rpk_dma_wr" -var "aw_credit_reg"
public_flat_rw -module "rpk_dma_wr" -var "b_count_reg"
public_flat_rw -module "rpk_dma_rd" -var "cmd_beats_reg"
public_flat_rw -module "rpk_dma_rd" -var "cmd_bursts_reg"
public_flat_rw -module "rpk_dma_rd" -var "done_bursts_reg"
public_flat_rw -module "rpk_job_fill" -var "rsp_reg"
public_flat_rw -module "rpk_job_drain" -var "rsp_reg"

// move queues of the multipliers
public_flat_rw -module "rpk_arith_route" -var "hold_reg"
public_flat_rw -module "rpk_arith_route" -var "left_n_reg"
public_flat_rw -module "rpk_arith_route" -var "left_reg"
public_flat_rw -module "rpk_arith_route" -var "live_n_reg"
public_flat_rw -module "rpk_arith_route" -var "quads_reg"
public_flat_rw -module "rpk_arith_route" -var "sel_n_reg"
public_flat_rw -module "rpk_arith_route" -var "sel_reg"
