`verilator_config
// the key store's ram predates the wrapper's zeroize pin; remove once it is connected
lint_off -rule PINMISSING -file "*rtl/rpk_keystore_mem.v" -match "*zeroize*"
