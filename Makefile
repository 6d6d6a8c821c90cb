# Tikopia-DPC checks; tools/README.rst says which tool runs each step

TOP := tk_dpc_top
FILELIST := rtl/tk_dpc.f
BUILD := build
SMALL_BUILD := NUM_CH=4 LOG_DEPTH=16
JOBS ?= $(shell nproc)

# SRAM macros of the large build's fault log; dv/models holds their
# simulation models
PDK_ROOT ?= /opt/pdk
SRAM_KIT := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS := RM_IHPSG13_1P_64x64_c2_bm_bist
SRAM_SLOW_LIBS := $(foreach m,$(SRAM_MACROS),$(SRAM_KIT)/lib/$(m)_slow_1p08V_125C.lib)
SRAM_MODELS := dv/models/models.f

include tools/tools.mk

# The SRAM macro's simulation model stands in for the macro in both linters
VERILATOR_LINT = verilator --lint-only -Wall --top-module $(TOP) --Mdir $(BUILD)/lint \
	rtl/lint_waivers.vlt -F $(FILELIST) -F $(SRAM_MODELS)
SLANG_LINT = slang -q --top $(TOP) -F $(FILELIST) -F $(SRAM_MODELS)

.PHONY: all lint test elab synth pnr gate model sweep mutants mutants-eqy coverage formal formal-long clean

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

# Synthesis builds under the margin and times against tk_dpc.sdc alone.
# SYNTH_MARGIN= runs without it.
SYNTH_MARGIN ?= syn/tk_dpc_margin.sdc
SYNTH_ARGS = $(if $(SYNTH_MARGIN),-margin $(SYNTH_MARGIN)) $(TOP) $(FILELIST) syn/tk_dpc.sdc \
	$(SYNTH_LIBERTY)

# Both builds run even if the first fails, and the target fails if either does
synth:
	@status=0; \
	$(SYNTH_CMD) $(SYNTH_ARGS) $(BUILD)/synth/large syn/tk_clk_gate_sg13g2.sv || status=1; \
	$(SYNTH_CMD) $(SYNTH_ARGS) $(BUILD)/synth/small syn/tk_clk_gate_sg13g2.sv \
		$(SMALL_BUILD) || status=1; \
	for build in large small; do \
		echo "== $$build build"; cat $(BUILD)/synth/$$build/summary.txt || status=1; \
	done; \
	exit $$status

# Layout of the whole top, one build after the other, with pnr/BUILD.mk and
# syn/tk_dpc.sdc, outside CI. PNR_MARGIN= builds the netlist without the
# synthesis margin. Both builds run even if the first fails.
PNR_BUILDS ?= large small
PNR_MARGIN ?= syn/tk_dpc_margin.sdc

pnr:
	@status=0; \
	for build in $(PNR_BUILDS); do \
		echo "== $$build build"; \
		params=""; [ $$build = small ] && params="$(SMALL_BUILD)"; \
		PNR_MARGIN=$(PNR_MARGIN) $(PNR_CMD) $$build $(BUILD)/pnr/$$build $$params || status=1; \
	done; \
	python3 pnr/summary.py $(addprefix $(BUILD)/pnr/,$(PNR_BUILDS)) || status=1; \
	exit $$status

# The routed netlist of the large build in the simulator, from unknown
# register values. tk_gate_reset_tb checks that every control output is known
# after reset. The top-level load step then runs on the netlist with the port
# checker bound (dv/gate/tk_gate_checker_bind.sv), and its figures are those
# of top_load_step on the RTL, with the same soft start.
GATE_NETLIST ?= $(BUILD)/pnr/large/flow/results/ihp-sg13g2/large/base/6_final.v

gate:
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST), run make pnr first"; exit 1; }
	mkdir -p $(BUILD)/gate/reset $(BUILD)/gate/load_step
	cd $(BUILD)/gate/reset && $(GATE_SIM_CMD) tk_gate_reset_tb $(CURDIR)/rtl/pkg/tk_pkg.sv \
		-F $(CURDIR)/$(SRAM_MODELS) $(abspath $(GATE_NETLIST)) $(CURDIR)/dv/gate/tk_gate_reset_tb.sv
	cd $(BUILD)/gate/load_step && $(GATE_SIM_CMD) tk_tb_top -F $(CURDIR)/dv/gate/tk_gate_top.f \
		$(abspath $(GATE_NETLIST)) +define+TK_GATE +test=load_step

sweep:
	python3 scripts/sweep.py
	python3 scripts/ff_sweep.py

model:
	@if [ -x model/run.sh ]; then model/run.sh; \
	else echo "model/run.sh is missing, so no model was run"; exit 1; fi

mutants:
	python3 scripts/mutants.py run --sim $(SIM) --build $(BUILD)/mutants --jobs $(JOBS)

# Equivalence proofs of the mutants that no test can kill, one .eqy file each
mutants-eqy:
	python3 scripts/mutant_eqy.py --build $(BUILD)/mutants_eqy --jobs $(JOBS)

# Line and branch coverage, measured in Verilator because the simulator
# measures none. Every test runs in both, and a test that passes in the
# simulator must pass in Verilator too, unless dv/known_issues_verilator.txt
# lists it. COVERAGE_SIM_SUMMARY names the summary of a simulator run (make
# test writes $(BUILD)/tests/summary.json), which is then used in place of a
# second run. It is read only once the Verilator run is over. Every Verilator
# model is built before the first test runs, so that no test waits on
# another's build.
COVERAGE := $(BUILD)/coverage
COVERAGE_TARGET ?= 90
COVERAGE_TIMEOUT ?= 1200
COVERAGE_SIM_SUMMARY ?=
COVERAGE_MODELS = SIM_VERILATOR_CACHE=$(abspath $(COVERAGE))/models

coverage:
	rm -rf $(COVERAGE)/verilator $(COVERAGE)/report
	rm -f $(COVERAGE)/sim/summary.json
	$(if $(COVERAGE_SIM_SUMMARY),,-python3 scripts/run_tests.py --sim $(SIM) \
		--build $(COVERAGE)/sim --jobs $(JOBS) --summary $(COVERAGE)/sim/summary.json)
	-$(COVERAGE_MODELS) scripts/sim_verilator --build-all --jobs $(JOBS)
	-$(COVERAGE_MODELS) python3 scripts/run_tests.py \
		--sim scripts/sim_verilator --build $(COVERAGE)/verilator --jobs $(JOBS) \
		--timeout $(COVERAGE_TIMEOUT) --summary $(COVERAGE)/verilator/summary.json
	python3 scripts/coverage.py \
		--sim-summary $(or $(COVERAGE_SIM_SUMMARY),$(COVERAGE)/sim/summary.json) \
		--verilator-summary $(COVERAGE)/verilator/summary.json \
		--known dv/known_issues_verilator.txt --exclusions dv/coverage_exclusions.txt \
		--target $(COVERAGE_TARGET) --out $(COVERAGE)/report

# Proofs of dv/formal. Any task that fails, stays undecided or cannot run
# fails the target, unless dv/formal/known_failures.txt lists it.
formal:
	python3 scripts/formal.py --build $(BUILD)/formal --jobs $(JOBS)

# Proofs of dv/formal/long, too slow for every run
formal-long:
	python3 scripts/formal.py --long --build $(BUILD)/formal_long --jobs $(JOBS)

clean:
	rm -rf $(BUILD)
