+incdir+rtl
rtl/rpk_ram_sp.v
rtl/rpk_secded_enc.v
rtl/rpk_secded_dec.v
rtl/rpk_opm_fold.v
rtl/rpk_fifo.v
rtl/rpk_opmem.v
rtl/rpk_entropy.v
rtl/rpk_fault_mon.v
rtl/rpk_dma_window.v
rtl/rpk_dma_pack.v
rtl/rpk_dma_unpack.v
rtl/rpk_release_gate.v
rtl/rpk_dma_opm_arb.v
rtl/rpk_dma_rd.v
rtl/rpk_dma_wr_data.v
rtl/rpk_dma_wr.v
rtl/rpk_dma.v
rtl/rpk_mul16.v
rtl/rpk_mm_tiles.v
rtl/rpk_mm_rows.v
rtl/rpk_mm_csa.v
rtl/rpk_mm_lane.v
rtl/rpk_mm_quot.v
rtl/rpk_mm_store.v
rtl/rpk_mm_accum.v
rtl/rpk_mm_fin.v
rtl/rpk_mm_ctrl.v
rtl/rpk_mm.v
rtl/rpk_wordmac.v
rtl/rpk_addsub_lane.v
rtl/rpk_const.v
rtl/rpk_modarith.v
rtl/rpk_cmd_mux.v
rtl/rpk_validator.v
rtl/rpk_ecc_frf_store.v
rtl/rpk_ecc_frf_lane.v
rtl/rpk_ecc_frf_xfer.v
rtl/rpk_ecc_frf_load.v
rtl/rpk_ecc_frf_cap.v
rtl/rpk_ecc_frf.v
rtl/rpk_ecc_ucode_ecdh.v
rtl/rpk_ecc_ucode_x25519.v
rtl/rpk_ecc_ucode_sign.v
rtl/rpk_ecc_ucode_verify.v
rtl/rpk_ecc_ucode.v
rtl/rpk_eccseq_bits.v
rtl/rpk_eccseq_codes.v
rtl/rpk_eccseq_chain.v
rtl/rpk_eccseq.v
rtl/rpk_ecc_curves.v
rtl/rpk_ecc.v
rtl/rpk_expseq_bits.v
rtl/rpk_expseq_prog.v
rtl/rpk_expseq_run.v
rtl/rpk_expseq.v
rtl/rpk_arith_route.v
rtl/rpk_arith.v
rtl/rpk_keystore_field.v
rtl/rpk_keystore_mem.v
rtl/rpk_keystore.v
rtl/rpk_regs.v
rtl/rpk_ring_sched.v
rtl/rpk_desc.v
rtl/rpk_job_addr.v
rtl/rpk_job_release.v
rtl/rpk_job_fill.v
rtl/rpk_job_drain.v
rtl/rpk_job_banks.v
rtl/rpk_job_record.v
rtl/rpk_job_table.v
rtl/rpk_job_spans.v
rtl/rpk_job_watchdog.v
rtl/rpk_job_ctrl.v
rtl/rpk_cpl.v
rtl/rpk_dma_cmd_mux.v
rtl/rpk_top.v
