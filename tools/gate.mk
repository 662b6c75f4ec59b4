# gate-level tests of the synthesized netlist of make synth on poppy, with the
# platform's cell models

FLOW_HOME    ?= /opt/orfs/flow
GATE_NETLIST ?= $(BUILD)/syn/rpk_top.v
GATE_BUILD   := $(BUILD)/gate
GATE_CELLS   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_TESTS   := crt-class-1 ecc-ecdh-p256

.PHONY: test-gate test-gate-reset $(addprefix test-gate-,$(GATE_TESTS))

test-gate: test-gate-reset $(addprefix test-gate-,$(GATE_TESTS))

# four states from unknown values, the cells' timing checks off
test-gate-reset:
	@mkdir -p $(GATE_BUILD)
	@test -f $(GATE_NETLIST) || { echo "FAIL: no netlist $(GATE_NETLIST); run make synth"; exit 1; }
	set -o pipefail; $(POPPY) sim -nospecify --timescale 1ns/1ps --top tb_reset --seed 1 -I$(RTL) dv/gate/tb_reset.sv $(GATE_NETLIST) \
	  $(wildcard $(GATE_CELLS)/asap7sc7p5t_*_RVT_*.v) $(GATE_CELLS)/empty.v $(MACRO_MODELS) \
	  2>&1 | tee $(GATE_BUILD)/reset.log
	@grep -q '^PASS' $(GATE_BUILD)/reset.log || { echo "FAIL: the reset test ended without its result"; exit 1; }

# the top-level harness on the netlist, built by the Verilator-compatible front
# end; the platform's flip-flop tables are replaced by its plain register models
GATE_BIN := $(GATE_BUILD)/Vrpk_top
$(GATE_BIN): $(GATE_NETLIST) $(TOP_HARNESS) $(TOP_HEADERS)
	@mkdir -p $(GATE_BUILD)
	$(POPPY) verilate --cc --exe --build -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  -x-assign unique -x-initial unique -I$(RTL) -O1 -CFLAGS "-O1 -std=c++17" -LDFLAGS "-lcrypto" \
	  -CFLAGS -I$(ROOT)/dv/top -CFLAGS -I$(ROOT)/dv/model --top-module rpk_top \
	  --Mdir $(GATE_BUILD)/obj -o $(GATE_BIN) $(GATE_NETLIST) \
	  $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(GATE_CELLS)/asap7sc7p5t_*_RVT_*.v)) \
	  $(GATE_CELLS)/dff.v $(GATE_CELLS)/empty.v $(MACRO_MODELS) $(addprefix $(ROOT)/,$(TOP_HARNESS)) \
	  >$(GATE_BUILD)/build.log 2>&1 || { tail -n 40 $(GATE_BUILD)/build.log; exit 1; }

$(addprefix test-gate-,$(GATE_TESTS)): test-gate-%: $(GATE_BIN)
	$(GATE_BIN) +test=$* $(TOP_RUNFLAGS)
