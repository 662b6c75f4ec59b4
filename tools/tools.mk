# targets that run the synthesizer, the simulator and the equivalence checker

GATESYN    ?= gatesyn
POPPY      ?= poppy
SYN_BUILD  := $(BUILD)/syn
SYN_THREADS ?= 4
export SYN_THREADS

.PHONY: elab $(addprefix elab-,$(BUILDS)) synth-mm synth-ecc synth

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	$(GATESYN) lint --top $* --rules chip --no-latches -I $(RTL) -f $(RTL)/$*.f \
	  $(addprefix --ours ,$(LINT_EXTRA_$*))

synth-mm:
	@mkdir -p $(SYN_BUILD)
	set -o pipefail; TMPDIR=/tmp $(GATESYN) tools/synth.tcl rpk_mm $(RTL)/rpk_mm.f syn/rpk_mm.sdc $(SYN_BUILD) \
	  2>&1 | tee $(SYN_BUILD)/rpk_mm.log
	set -o pipefail; bash tools/check_keep.sh tools/keep_rpk_mm.txt $(SYN_BUILD)/rpk_mm.v \
	  2>&1 | tee $(SYN_BUILD)/rpk_mm_keep.log
	set -o pipefail; bash tools/check_slack.sh $(SYN_BUILD)/rpk_mm.log rpk_mm 2>&1 | tee $(SYN_BUILD)/rpk_mm_slack.log

synth-ecc:
	@mkdir -p $(SYN_BUILD)
	set -o pipefail; TMPDIR=/tmp $(GATESYN) tools/synth.tcl rpk_ecc $(RTL)/rpk_ecc.f syn/rpk_ecc.sdc $(SYN_BUILD) \
	  2>&1 | tee $(SYN_BUILD)/rpk_ecc.log
	set -o pipefail; bash tools/check_keep.sh tools/keep_rpk_ecc.txt $(SYN_BUILD)/rpk_ecc.v \
	  2>&1 | tee $(SYN_BUILD)/rpk_ecc_keep.log
	set -o pipefail; bash tools/check_slack.sh $(SYN_BUILD)/rpk_ecc.log rpk_ecc 2>&1 | tee $(SYN_BUILD)/rpk_ecc_slack.log

synth:
	@mkdir -p $(SYN_BUILD)
	set -o pipefail; TMPDIR=/tmp $(GATESYN) tools/synth.tcl rpk_top $(RTL)/rpk_top.f syn/rpk_top.sdc $(SYN_BUILD) \
	  2>&1 | tee $(SYN_BUILD)/rpk_top.log
	set -o pipefail; bash tools/check_keep.sh tools/keep_rpk_top.txt $(SYN_BUILD)/rpk_top.v \
	  2>&1 | tee $(SYN_BUILD)/rpk_top_keep.log
	set -o pipefail; bash tools/check_slack.sh $(SYN_BUILD)/rpk_top.log rpk_top 2>&1 | tee $(SYN_BUILD)/rpk_top_slack.log

# the top-level harness built by the team simulator's Verilator-compatible front end
POPPY_BUILD := $(BUILD)/second-sim
TOP_TESTS   += test-top-second-sim
# the team simulator counts no coverage, so its build has none
COVERAGE_NONE += test-top-second-sim

.PHONY: test-top-second-sim test-top-second-sim-long
test-top-second-sim:
	$(MAKE) --no-print-directory TOP_SIM="$(POPPY) verilate" BUILD=$(POPPY_BUILD) COVERAGE= \
	  test-top-rsa-malformed

# both RSA_PUBLIC tests of chosen and rejected operands, outside make ci
test-top-second-sim-long:
	$(MAKE) --no-print-directory TOP_SIM="$(POPPY) verilate" BUILD=$(POPPY_BUILD) COVERAGE= \
	  test-top-rsa-chosen test-top-rsa-malformed
