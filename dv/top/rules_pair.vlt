`verilator_config

// registers that test-top-rules-* read or write through VPI, public in the fault-injection build only

// sequencer and validator states, each with its complement
public_flat_rw -module "rpk_expseq" -var "state_reg"
public_flat_rw -module "rpk_expseq_run" -var "state_reg"
public_flat_rw -module "rpk_expseq_run" -var "state_n_reg"
public_flat_rw -module "rpk_eccseq" -var "state_reg"
public_flat_rw -module "rpk_validator" -var "state_reg"
public_flat_rw -module "rpk_validator" -var "state_n_reg"

// keep pairs of the write path
public_flat_rw -module "rpk_dma_wr" -var "cmd_keep_reg"
public_flat_rw -module "rpk_dma_wr" -var "cmd_keep_n_reg"
public_flat_rw -module "rpk_dma_wr" -var "rb_keep_n_reg"
public_flat_rw -module "rpk_dma_wr_data" -var "w_keep_reg"
public_flat_rw -module "rpk_dma_wr_data" -var "w_keep_n_reg"

// job table states and the span watchdog's fault
public_flat_rw -module "rpk_job_table" -var "state_reg"
public_flat_rw -module "rpk_job_table" -var "state_n_reg"
public_flat_rw -module "rpk_job_watchdog" -var "fault_span_reg"
