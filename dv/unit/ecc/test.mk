UNIT_TESTS += test-ecc test-ecc-wide test-ecdsa test-ecdsa-verify
LONG_TESTS += test-ecc-long test-ecdsa-long
FIGURES    += ecc-step

ECC_DIR      := dv/unit/ecc
ECC_BUILD    := $(BUILD)/ecc
ECC_SEED     ?= 1
ECC_ARGS     ?=
ECC_FILES    ?= -f rtl/rpk_ecc.f
ECC_CHECKERS := dv/checkers/rpk_arith_chk.sv dv/checkers/rpk_modarith_chk.sv \
                dv/checkers/rpk_mm_chk.sv $(wildcard dv/checkers/rpk_ecc*_chk.sv)
# the sequencer's ladder step mark, a path under tb_ecc
ECC_STEP_MARK ?= u_ecc.u_seq.ladder_step
# flags that every data register of the file and of the sequencer is zero
ECC_FRF_ZERO  ?= u_ecc.u_frf.u_ecc_frf_chk.data_zero
ECC_SEQ_ZERO  ?= u_ecc.u_seq.u_bits.u_bits_chk.seq_data_zero
# the sequencer's program counter, for the phase figures of +pcs=
ECC_PC_MARK   ?= u_ecc.u_seq.pc_reg
ECC_DEFINES  := $(if $(ECC_STEP_MARK),+define+ECC_STEP_MARK=$(ECC_STEP_MARK)) \
                $(if $(ECC_FRF_ZERO),+define+ECC_FRF_ZERO=$(ECC_FRF_ZERO)) \
                $(if $(ECC_SEQ_ZERO),+define+ECC_SEQ_ZERO=$(ECC_SEQ_ZERO)) \
                $(if $(ECC_PC_MARK),+define+ECC_PC_MARK=$(ECC_PC_MARK))
ECC_SOURCES  := -f rtl/rpk_arith.f -f rtl/rpk_common.f -f rtl/macros.f $(ECC_FILES)
ECC_OUT      := $(ECC_BUILD)/rtl
ECC_BIN      := $(ECC_OUT)/Vtb_ecc
ECC_RUN      := $(ECC_BIN) +verilator+rand+reset+2 +verilator+seed+$(ECC_SEED) +seed=$(ECC_SEED)

$(ECC_BIN): $(COVER_DEPS) $(wildcard rtl/*.f) $(wildcard rtl/rpk_*.v) rtl/rpk_defs.vh $(ECC_CHECKERS) \
    $(wildcard $(ECC_DIR)/*)
	@mkdir -p $(ECC_OUT)
	$(VERILATOR) $(VFLAGS) --top-module tb_ecc --Mdir $(ECC_OUT) -o Vtb_ecc $(ECC_DEFINES) $(call cover_flags,tb_ecc) \
	  -CFLAGS -I$(ROOT)/$(ECC_DIR) $(ECC_SOURCES) $(ECC_CHECKERS) \
	  $(ECC_DIR)/tb_ecc.sv $(ECC_DIR)/tb_ecc.cpp >$(ECC_BUILD)/build.log 2>&1 \
	  || { tail -n 40 $(ECC_BUILD)/build.log; exit 1; }

.PHONY: test-ecc test-ecc-wide test-ecc-long test-ecdsa test-ecdsa-verify test-ecdsa-long ecc-step ecc-bin
TEST_PREREQS += $(ECC_BIN)
ecc-bin: $(ECC_BIN)

# P-256 and Curve25519: two random jobs each with their directed cases, entropy
# at its edges, a back-to-back pair, zeroize and an alarm inside the ladder
test-ecc: $(ECC_BIN)
	$(ECC_RUN) +curves=14 +alarm=20000 $(ECC_ARGS)

# P-384 and P-521: a random job and a rejected point each, and x + p on P-521
test-ecc-wide: $(ECC_BIN)
	$(ECC_RUN) +curves=23 +nozeroize $(ECC_ARGS)

# eight random jobs per curve and every directed case on every curve, about fifteen minutes
test-ecc-long: $(ECC_BIN)
	$(ECC_RUN) +long +randoms=8 +alarm=20000 $(ECC_ARGS)

# ECDSA_SIGN against OpenSSL: two random signatures and the directed cases on P-256,
# one random signature and s = 0 on P-384 and P-521, then zeroize, and an alarm inside
# the ladder
test-ecdsa: $(ECC_BIN)
	$(ECC_RUN) +opcodes=s +curves=123 +alarm=20000 $(ECC_ARGS)

# ECDSA_VERIFY of two OpenSSL signatures and the directed cases, on P-256 only
test-ecdsa-verify: $(ECC_BIN)
	$(ECC_RUN) +opcodes=v +curves=1 +nozeroize $(ECC_ARGS)

# eight random jobs per curve and every directed case of both ECDSA opcodes
test-ecdsa-long: $(ECC_BIN)
	$(ECC_RUN) +long +opcodes=sv +curves=123 +randoms=8 +alarm=20000 $(ECC_ARGS)

# T_SEQ per opcode and curve, and the ladder step from the sequencer's step mark
ecc-step: $(ECC_BIN)
	$(ECC_RUN) +opcodes=dxsv +randoms=1 +nodirected +nozeroize +steps $(ECC_ARGS)
