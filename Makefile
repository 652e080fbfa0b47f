# Clarity-TSU and Clarity-TSCH build and check targets

SHELL      := /bin/bash
PYTHON     ?= python3
BUILD      ?= build
JOBS       ?= $(shell nproc)
TOP        := cty_tsu
RTL        := $(shell cat rtl/cty_tsu.f)
CHK        := $(shell cat rtl/chk/cty_chk.f)
TSCH_TOP   := cty_tsch
TSCH_RTL   := $(shell cat rtl/cty_tsch.f)
TSCH_CHK   := $(shell cat rtl/chk/cty_tsch_chk.f)
VLT        := rtl/lint.vlt
PDK_ROOT   ?= /opt/pdk
CELL_LIB   := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GATE_SEEDS ?= 1 2 3
FORMAL     ?= $(wildcard dv/formal/*.sby)
NETLIST    ?=
GATESIM    := $(BUILD)/gatesim
SYN_NETLIST := $(GATESIM)/syn/$(TOP)/results/ihp-sg13g2/$(TOP)/base/1_2_yosys.v

.PHONY: all ci lint elab test net coverage model formal synth gates gatesim pnr mutants format clean

all: lint elab test

# Run what CI runs
ci:
	bash .ci/run

# Lint each block alone and with its checkers
lint:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall --top-module $(TOP) $(VLT) $(RTL)
	verilator --lint-only -Wall --assert --top-module $(TOP) $(VLT) $(RTL) $(CHK)
	slang --top $(TOP) -Wextra -Werror $(RTL)
	slang --top $(TOP) -Wextra -Werror $(RTL) $(CHK)
	verilator --lint-only -Wall --top-module $(TSCH_TOP) $(VLT) $(TSCH_RTL)
	verilator --lint-only -Wall --assert --top-module $(TSCH_TOP) $(VLT) $(TSCH_RTL) $(TSCH_CHK)
	slang --top $(TSCH_TOP) -Wextra -Werror $(TSCH_RTL)
	slang --top $(TSCH_TOP) -Wextra -Werror $(TSCH_RTL) $(TSCH_CHK)

# Elaborate in Yosys and reject latches, loops, undriven and multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -p "read_slang --top $(TOP) $(RTL); hierarchy -check -top $(TOP); script syn/elab.ys"
	yosys -q -l $(BUILD)/elab/elab_tsch.log -p "read_slang --top $(TSCH_TOP) $(TSCH_RTL); hierarchy -check -top $(TSCH_TOP); script syn/elab.ys"

test:
	@mkdir -p $(BUILD)
	$(PYTHON) -m pytest dv -m "not net" -n $(JOBS) -p no:cacheprovider --junitxml=$(BUILD)/test-results.xml -q -rfEx

# Run the network tests of both blocks together, one TSU and one TSCH per node
net:
	@mkdir -p $(BUILD)
	$(PYTHON) -m pytest dv -m net -n $(JOBS) -p no:cacheprovider --junitxml=$(BUILD)/net-results.xml -q -rfEx

# Run the whole suite once in its own build with coverage and every checker,
# then merge line, branch and cover point coverage. The test results and the
# pytest status are kept beside the report for CI.
coverage:
	rm -rf $(BUILD)/coverage
	@mkdir -p $(BUILD)/coverage
	CTY_COVERAGE=1 CTY_BUILD_ROOT=$(abspath $(BUILD)/coverage) \
	  $(PYTHON) -m pytest dv -m "not net" -n $(JOBS) -p no:cacheprovider -q -rfEx \
	  --junitxml=$(BUILD)/coverage/test-results.xml; \
	tests=$$?; echo $$tests > $(BUILD)/coverage/test-status; \
	$(PYTHON) scripts/coverage.py $(BUILD)/coverage && exit $$tests

model:
	bash model/run.sh

# Run every SymbiYosys proof and print one line each; anything but PASS fails
formal:
	@mkdir -p $(BUILD)/formal
	@failed=0; for file in $(FORMAL); do \
	  name=$$(basename $$file .sby); \
	  TMPDIR=/tmp sby -f -d $(BUILD)/formal/$$name $$file > $(BUILD)/formal/$$name.log 2>&1; \
	  read result code seconds < $(BUILD)/formal/$$name/status || result=ERROR; \
	  mode=$$(sed -n 's/^mode *//p' $$file); \
	  depth=$$(sed -n 's/^depth *//p' $$file); \
	  engine=$$(sed -n '/^\[engines\]/{n;p;}' $$file); \
	  case "$$mode $$engine" in \
	    bmc*) bound="bounded, depth $${depth:-20}" ;; \
	    *smtbmc*) bound="unbounded, induction $${depth:-20}" ;; \
	    *) bound="unbounded" ;; \
	  esac; \
	  case "$$result" in PASS | FAIL) ;; *) result=UNDECIDED ;; esac; \
	  printf 'formal: %-18s %-9s %-24s %-14s %5s s\n' "$$name" "$$result" "$$bound" "$$engine" "$${seconds:-?}"; \
	  [ "$$result" = PASS ] || failed=1; \
	done; exit $$failed

synth:
	bash syn/run.sh synth $(DESIGNS)

# Simulate both views of the register group side by side with the library cell model
gates:
	@mkdir -p $(BUILD)/gates
	sed 's/^module cty_gated_reg /module cty_gated_reg_gate /' rtl/syn/cty_gated_reg.sv > $(BUILD)/gates/cty_gated_reg_gate.sv
	grep -q '^module cty_gated_reg_gate ' $(BUILD)/gates/cty_gated_reg_gate.sv
	set -o pipefail; iverilog -g2012 -gno-specify -s cty_gated_reg_tb -o $(BUILD)/gates/tb.vvp \
	  syn/cty_gated_reg_tb.sv rtl/cty_gated_reg.sv $(BUILD)/gates/cty_gated_reg_gate.sv \
	  $(CELL_LIB)/sg13g2_stdcell.v $(CELL_LIB)/sg13g2_udp.v 2>&1 | { grep -v 'sorry: ifnone' || true; }
	set -o pipefail; for seed in $(GATE_SEEDS); do \
	  vvp -n $(BUILD)/gates/tb.vvp +seed=$$seed | tee $(BUILD)/gates/seed$$seed.log; \
	  grep -q '^gates: PASS' $(BUILD)/gates/seed$$seed.log || exit 1; \
	done

# Synthesize the whole block unless NETLIST names a netlist, then run the gate-level tests in Icarus
gatesim:
	@mkdir -p $(GATESIM)
	if [ -z "$(NETLIST)" ]; then \
	  CTY_SYN_BUILD=$(abspath $(GATESIM)/syn) TMPDIR=/tmp bash syn/run.sh synth $(TOP) || exit 1; \
	fi
	$(PYTHON) scripts/gatesim.py --netlist $(or $(NETLIST),$(SYN_NETLIST)) --cells $(CELL_LIB) --build $(GATESIM)

pnr:
	bash syn/run.sh pnr $(DESIGNS)

mutants:
	$(PYTHON) dv/mutants/mutants.py run

format:
	verible-verilog-format --inplace $(RTL) $(CHK) rtl/syn/*.sv dv/tb/*.sv syn/*.sv

clean:
	rm -rf $(BUILD)
