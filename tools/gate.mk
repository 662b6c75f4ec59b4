# gate-level tests of the synthesized netlist of make synth on poppy, with the
# platform's cell models

FLOW_HOME    ?= /opt/orfs/flow
GATE_NETLIST ?= $(BUILD)/syn/rpk_top.v
GATE_BUILD   := $(BUILD)/gate
GATE_CELLS   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_TESTS   := crt-class-1 ecc-ecdh-p256
GATE_JOBS    ?= 1

.PHONY: test-gate test-gate-reset test-gate-cells $(addprefix test-gate-,$(GATE_TESTS))

test-gate: test-gate-reset test-gate-cells $(addprefix test-gate-,$(GATE_TESTS))

# four states from unknown values, the cells' timing checks off
test-gate-reset:
	@mkdir -p $(GATE_BUILD)
	@test -f $(GATE_NETLIST) || { echo "FAIL: no netlist $(GATE_NETLIST); run make synth"; exit 1; }
	set -o pipefail; $(POPPY) sim --threads $(GATE_JOBS) -nospecify --timescale 1ns/1ps --top tb_reset --seed 1 -I$(RTL) dv/gate/tb_reset.sv $(GATE_NETLIST) \
	  $(wildcard $(GATE_CELLS)/asap7sc7p5t_*_RVT_*.v) $(GATE_CELLS)/empty.v $(MACRO_MODELS) \
	  2>&1 | tee $(GATE_BUILD)/reset.log
	@grep -q '^PASS' $(GATE_BUILD)/reset.log || { echo "FAIL: the reset test ended without its result"; exit 1; }

# The top-level harness on the netlist, built by the Verilator-compatible front
# end. The netlist is first rewritten with each cell as its Liberty function,
# which the front end reads far faster than 1.3 million instances of the kit's
# models. The build's peak memory is kept in build.time.
GATE_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_LIBS    := $(foreach name,AO INVBUF OA SIMPLE,$(wildcard $(GATE_LIB_DIR)/asap7sc7p5t_$(name)_RVT_SS_nldm_*.lib.gz)) \
                $(wildcard $(GATE_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib)
GATE_FLAT    := $(GATE_BUILD)/rpk_top_flat.v
GATE_BIN     := $(GATE_BUILD)/Vrpk_top

# each cell type of the netlist, rewritten, against the kit's model
test-gate-cells:
	@mkdir -p $(GATE_BUILD)
	@test -f $(GATE_NETLIST) || { echo "FAIL: no netlist $(GATE_NETLIST); run make synth"; exit 1; }
	python3 dv/gate/cell_check.py $(GATE_NETLIST) $(GATE_BUILD)/tb_cells.sv $(GATE_LIBS)
	set -o pipefail; $(POPPY) sim --threads 1 -nospecify --timescale 1ns/1ps --top tb_cells --seed 1 \
	  $(GATE_BUILD)/tb_cells.sv $(wildcard $(GATE_CELLS)/asap7sc7p5t_*_RVT_*.v) $(GATE_CELLS)/empty.v \
	  2>&1 | tee $(GATE_BUILD)/cells.log
	@grep -q '^PASS' $(GATE_BUILD)/cells.log || { echo "FAIL: the cell check ended without its result"; exit 1; }

$(GATE_FLAT): $(GATE_NETLIST) dv/gate/flatten_netlist.py
	@mkdir -p $(GATE_BUILD)
	@test -n "$(GATE_LIBS)" || { echo "FAIL: no Liberty files in $(GATE_LIB_DIR)"; exit 1; }
	python3 dv/gate/flatten_netlist.py $(GATE_NETLIST) $@.part $(GATE_LIBS) --keep fakeram7_2048x39
	mv $@.part $@

$(GATE_BIN): $(GATE_FLAT) dv/gate/rpk_gate_peek.sv $(TOP_HARNESS) $(TOP_HEADERS)
	/usr/bin/time -v -o $(GATE_BUILD)/build.time $(POPPY) verilate --cc --exe --build -j $(GATE_JOBS) \
	  -Wno-fatal -Wno-lint -Wno-style -x-assign unique -x-initial unique -I$(RTL) \
	  -CFLAGS "-O1 -std=c++17" -LDFLAGS "-lcrypto" \
	  -CFLAGS -I$(ROOT)/dv/top -CFLAGS -I$(ROOT)/dv/model --top-module rpk_top \
	  --Mdir $(GATE_BUILD)/obj -o $(GATE_BIN) $(GATE_FLAT) $(MACRO_MODELS) $(ROOT)/dv/gate/rpk_gate_peek.sv \
	  $(addprefix $(ROOT)/,$(TOP_HARNESS)) \
	  >$(GATE_BUILD)/build.log 2>&1 || { tail -n 40 $(GATE_BUILD)/build.log; exit 1; }
	@grep -E 'Maximum resident|Elapsed' $(GATE_BUILD)/build.time

$(addprefix test-gate-,$(GATE_TESTS)): test-gate-%: $(GATE_BIN)
	$(GATE_BIN) +test=$* $(TOP_RUNFLAGS)
