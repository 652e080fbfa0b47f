# Clarity-TSU build and check targets

SHELL      := /bin/bash
PYTHON     ?= python3
BUILD      ?= build
JOBS       ?= $(shell nproc)
TOP        := cty_tsu
RTL        := $(shell cat rtl/cty_tsu.f)
CHK        := $(shell cat rtl/chk/cty_chk.f)
VLT        := rtl/lint.vlt

.PHONY: all ci lint elab test model synth pnr mutants format clean

all: lint elab test

# Run what CI runs
ci:
	bash .ci/run

# Lint the design alone and the design with its checkers
lint:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall --top-module $(TOP) $(VLT) $(RTL)
	verilator --lint-only -Wall --assert --top-module $(TOP) $(VLT) $(RTL) $(CHK)
	slang --top $(TOP) -Wextra -Werror $(RTL)
	slang --top $(TOP) -Wextra -Werror $(RTL) $(CHK)

# Elaborate in Yosys and reject latches, loops, undriven and multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -p "read_slang --top $(TOP) $(RTL); script syn/elab.ys"

test:
	@mkdir -p $(BUILD)
	$(PYTHON) -m pytest dv -n $(JOBS) -p no:cacheprovider --junitxml=$(BUILD)/test-results.xml -q -rfEx

model:
	bash model/run.sh

synth:
	bash syn/run.sh synth $(DESIGNS)

pnr:
	bash syn/run.sh pnr

mutants:
	$(PYTHON) dv/mutants/mutants.py run

format:
	verible-verilog-format --inplace $(RTL) $(CHK) dv/tb/*.sv

clean:
	rm -rf $(BUILD)
