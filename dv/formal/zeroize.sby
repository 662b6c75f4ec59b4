[tasks]
zeroize_opmem
zeroize_keys
zeroize_fault

[options]
mode prove
depth 4

[engines]
zeroize_opmem: smtbmc yices
zeroize_keys: smtbmc bitwuzla
zeroize_fault: abc pdr

[script]
zeroize_opmem: read_slang --top rpk_formal_zeroize_opmem --blackboxed-module fakeram7_2048x39 -I rtl rtl/macros/fakeram7_2048x39.v rtl/rpk_ram_sp.v rtl/rpk_secded_enc.v rtl/rpk_secded_dec.v rtl/rpk_opm_fold.v rtl/rpk_opmem.v rpk_formal_zeroize_opmem.sv
zeroize_opmem: prep -top rpk_formal_zeroize_opmem
zeroize_keys: read_slang --top rpk_formal_zeroize_keys --blackboxed-module fakeram7_2048x39 -I rtl rtl/macros/fakeram7_2048x39.v rtl/rpk_ram_sp.v rtl/rpk_secded_enc.v rtl/rpk_secded_dec.v rtl/rpk_keystore_mem.v rpk_formal_zeroize_keys.sv
zeroize_keys: prep -top rpk_formal_zeroize_keys
zeroize_fault: read_slang --top rpk_formal_zeroize_fault -I rtl rtl/rpk_fault_mon.v rpk_formal_zeroize_fault.sv
zeroize_fault: prep -top rpk_formal_zeroize_fault

[files]
rpk_formal_zeroize_opmem.sv
rpk_formal_zeroize_keys.sv
rpk_formal_zeroize_fault.sv
rtl ../../rtl
