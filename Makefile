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

# compiler optimization of the test models, -O1 in the mutant copies. It goes to the
# generated makefile's OPT_FAST, since in -CFLAGS it would also reach the model's run-once
# code (constructors, coverage points, initial settle), which then compiles at -O0. The
# simulator may join a model's C++ files into one for each build job (three files of the
# top model at -j 3), so joining is turned off and every machine compiles the same files.
SIM_OPT    ?= -O2
VFLAGS     := --cc --exe --build -j $(JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
              -x-assign unique -x-initial unique -I$(RTL) -O2 --output-groups 0 \
              -CFLAGS "-std=c++17" -LDFLAGS "-lcrypto" \
              -MAKEFLAGS OPT_FAST=$(SIM_OPT) -MAKEFLAGS OPT_SLOW=-O0
# models whose tests run for seconds compile at QUICK_OPT, since at SIM_OPT their compile takes
# more CPU than their runs save
QUICK_OPT  ?= -O1
VFLAGS_QUICK = $(subst OPT_FAST=$(SIM_OPT),OPT_FAST=$(QUICK_OPT),$(VFLAGS))

# every test model counts line, branch and cover-point coverage, and each run
# writes its own data under build/coverage; COVERAGE= builds the models without
COVERAGE    ?= 1
COVERAGE_DIR := $(BUILD)/coverage
COVER_FILES := $(ROOT)/dv/coverage/rpk_coverage_dump.sv $(ROOT)/dv/coverage/rpk_coverage_dump.cpp \
               $(sort $(wildcard $(ROOT)/dv/coverage/rpk_*_cov.sv))
COVER_DEPS  := $(if $(COVERAGE),$(COVER_FILES))
# the Verilator options of a test model whose top module is $(1)
cover_flags = $(if $(COVERAGE),--coverage-line --coverage-user +define+RPK_COVERAGE_TOP=$(1) $(COVER_FILES))

# objects that two builds share are compiled once; a mutant run sets its own cache
OBJCACHE      ?= $(ROOT)/dv/mutants/objcache.sh
OBJCACHE_DIR  ?= $(BUILD)/objcache
OBJCACHE_ROOT ?= $(ROOT)
export OBJCACHE OBJCACHE_DIR OBJCACHE_ROOT

UNIT_TESTS :=
TOP_TESTS  :=
# long runs outside make ci, run by make test-long
LONG_TESTS :=
FIGURES    :=
MUTANT_TESTS := mutants
# binaries that several test targets share, built once before they run
TEST_PREREQS :=

include $(wildcard dv/unit/*/test.mk)
include $(wildcard dv/top/test.mk)
include $(wildcard tools/*.mk)
-include dv/formal/formal.mk

# targets whose runs use no coverage build and so leave no coverage data
COVERAGE_NONE  += test-top-selftest check-curves
COVERAGE_TESTS  = $(filter-out $(COVERAGE_NONE),$(UNIT_TESTS) $(TOP_TESTS))

.PHONY: all ci lint test test-long elab coverage formal figures clean test-prereqs $(addprefix lint-,$(BUILDS))

all: lint test elab

# lint, elaboration, the proofs, the mutants and every test, counted as one
# run; all but the tests share no test binary and start beside their build,
# and the coverage report merges the tests' data once they have ended
ci:
	@bash dv/run_tests.sh $(addprefix --early ,formal $(MUTANT_TESTS) $(addprefix lint-,$(BUILDS)) \
	  $(addprefix elab-,$(BUILDS))) --late coverage $(UNIT_TESTS) $(TOP_TESTS)

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall -I$(RTL) $(RTL)/lint_waivers.vlt -f $(RTL)/$*.f $(LINT_EXTRA_$*) --top-module $*
	$(SLANG) -q --top $* -I $(RTL) -f $(RTL)/$*.f $(LINT_EXTRA_$*)

test:
	@bash dv/run_tests.sh $(UNIT_TESTS) $(TOP_TESTS)

test-long:
	@bash dv/run_tests.sh $(LONG_TESTS)

# merges and reports the data of the last test run, and runs nothing itself
coverage:
	@mkdir -p $(COVERAGE_DIR)
	@set -o pipefail; python3 dv/coverage/report.py --root $(ROOT) --build $(BUILD) --data $(COVERAGE_DIR)/data \
	  --out $(COVERAGE_DIR) $(COVERAGE_TESTS) | tee $(COVERAGE_DIR)/summary.txt

# the proofs come with dv/formal/formal.mk, and without it the check fails
ifeq ($(wildcard dv/formal/formal.mk),)
formal:
	@echo "dv/formal/formal.mk is missing, so no proof ran"; exit 1
endif

figures: $(FIGURES)

test-prereqs: $(TEST_PREREQS)

# every mutant of dv/mutants/mutants.tsv against its catching test, or only
# the rows listed in MUTANTS
MUTANTS ?=
.PHONY: mutants
mutants:
	@bash dv/mutants/run.sh $(MUTANTS)

# the top-level tests that carry the job path's mutants, shortest first
.PHONY: test-top-core
test-top-core: test-top-interrupts test-top-ring-abort test-top-bus-errors test-top-ordering \
  test-top-rsa-classes test-top-decoder

clean:
	rm -rf $(BUILD)
