[tasks]
gate_decision
gate_beats

[options]
mode prove

[engines]
gate_decision: smtbmc yices
gate_beats: abc pdr

[script]
gate_decision: read_slang --top rpk_formal_release -I rtl rtl/rpk_job_release.v rpk_formal_release.sv
gate_decision: prep -top rpk_formal_release
gate_beats: read_slang --top rpk_formal_gate -I rtl rtl/rpk_fifo.v rtl/rpk_ram_sp.v rtl/rpk_secded_enc.v rtl/rpk_secded_dec.v rtl/rpk_opm_fold.v rtl/rpk_dma_unpack.v rtl/rpk_release_gate.v rtl/rpk_dma_wr_data.v rpk_formal_gate.sv
gate_beats: prep -top rpk_formal_gate

[files]
rpk_formal_release.sv
rpk_formal_gate.sv
rtl ../../rtl
