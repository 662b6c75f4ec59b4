# Richmond-PKA build and test entry points

SHELL      := /bin/bash
ROOT       := $(abspath .)
BUILD      := $(ROOT)/build
RTL        := $(ROOT)/rtl
VERILATOR  ?= verilator
SLANG      ?= slang
JOBS       ?= $(shell nproc)

# shipped builds, each a file list rtl/<top>.f
BUILDS     := rpk_top rpk_mm rpk_modarith

# simulation models of the SRAM macros, for builds that contain them
MACRO_MODELS := $(RTL)/macros/fakeram7_2048x39.v
LINT_EXTRA_rpk_top := $(MACRO_MODELS)

VFLAGS     := --cc --exe --build -j $(JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
              -x-assign unique -x-initial unique -I$(RTL) -O2 \
              -CFLAGS "-O2 -std=c++17" -LDFLAGS "-lcrypto"

UNIT_TESTS :=
TOP_TESTS  :=
FIGURES    :=
MUTANT_TESTS := mutants
# binaries that several test targets share, built once before they run
TEST_PREREQS :=

include $(wildcard dv/unit/*/test.mk)
include $(wildcard dv/top/test.mk)
include $(wildcard tools/*.mk)
-include dv/formal/formal.mk

.PHONY: all ci lint test elab figures clean test-prereqs $(addprefix lint-,$(BUILDS))

all: lint test elab

# lint, elaboration and every test, counted as one run; the mutants, lint and
# elaboration share no test binary and start beside their build
ci:
	@bash dv/run_tests.sh $(addprefix --early ,$(MUTANT_TESTS) $(addprefix lint-,$(BUILDS)) \
	  $(addprefix elab-,$(BUILDS))) $(UNIT_TESTS) $(TOP_TESTS)

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall -I$(RTL) $(RTL)/lint_waivers.vlt -f $(RTL)/$*.f $(LINT_EXTRA_$*) --top-module $*
	$(SLANG) -q --top $* -I $(RTL) -f $(RTL)/$*.f $(LINT_EXTRA_$*)

test:
	@bash dv/run_tests.sh $(UNIT_TESTS) $(TOP_TESTS)

figures: $(FIGURES)

test-prereqs: $(TEST_PREREQS)

# every mutant of dv/mutants/mutants.tsv against its catching test
.PHONY: mutants
mutants:
	@bash dv/mutants/run.sh

# the top-level tests that carry the job path's mutants, shortest first
.PHONY: test-top-core
test-top-core: test-top-interrupts test-top-ring-abort test-top-bus-errors test-top-ordering \
  test-top-rsa-classes test-top-decoder

clean:
	rm -rf $(BUILD)
