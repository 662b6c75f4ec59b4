`verilator_config

// multipliers and the arithmetic complex
public_flat_rw -module "rpk_mm*" -var "*_reg"
public_flat_rw -module "rpk_arith*" -var "*_reg"
public_flat_rw -module "rpk_modarith" -var "*_reg"
public_flat_rw -module "rpk_const" -var "*_reg"
public_flat_rw -module "rpk_wordmac" -var "*_reg"
public_flat_rw -module "rpk_addsub_lane" -var "*_reg"

// ECC complex, field register file and exponentiation sequencer
public_flat_rw -module "rpk_ecc*" -var "*_reg"
public_flat_rw -module "rpk_expseq*" -var "*_reg"
public_flat_rw -module "rpk_validator" -var "*_reg"

// DMA data path, beat FIFOs and the release gate
public_flat_rw -module "rpk_dma_rd" -var "*_reg"
public_flat_rw -module "rpk_dma_wr_data" -var "*_reg"
public_flat_rw -module "rpk_fifo" -var "*_reg"
public_flat_rw -module "rpk_job_table" -var "gate*_reg"
