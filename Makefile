# Tikopia-DPC checks; tools/README.rst says which tool runs each step

TOP := tk_dpc_top
FILELIST := rtl/tk_dpc.f
BUILD := build
SMALL_BUILD := NUM_CH=4 LOG_DEPTH=16
JOBS ?= $(shell nproc)

include tools/tools.mk

VERILATOR_LINT = verilator --lint-only -Wall --top-module $(TOP) --Mdir $(BUILD)/lint \
	rtl/lint_waivers.vlt -F $(FILELIST)
SLANG_LINT = slang -q --top $(TOP) -F $(FILELIST)

.PHONY: all lint test elab synth model mutants clean

all: lint test elab

lint:
	$(VERILATOR_LINT)
	$(VERILATOR_LINT) $(addprefix -G,$(SMALL_BUILD))
	$(SLANG_LINT)
	$(SLANG_LINT) $(addprefix -G ,$(SMALL_BUILD))

test:
	python3 scripts/run_tests.py --sim $(SIM) --build $(BUILD)/tests --jobs $(JOBS) \
		--summary $(BUILD)/tests/summary.json

elab:
	$(ELAB_CMD) -F $(FILELIST)
	$(ELAB_CMD) $(addprefix -G ,$(SMALL_BUILD)) -F $(FILELIST)

synth:
	mkdir -p $(BUILD)/synth
	$(SYNTH_CMD) $(TOP) $(FILELIST) syn/tk_dpc.sdc $(SYNTH_LIBERTY) $(BUILD)/synth \
		syn/tk_clk_gate_sg13g2.sv
	cat $(BUILD)/synth/summary.txt

model:
	@if [ -x model/run.sh ]; then model/run.sh; \
	else echo "model/run.sh is missing, so no model was run"; exit 1; fi

mutants:
	python3 scripts/mutants.py run --sim $(SIM) --build $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
