# =============================================================================
# Makefile
# Lint, elaboration, tests and synthesis of Fusilier-PF
# =============================================================================
SHELL      := /bin/bash
BUILD      ?= build
JOBS       ?= $(shell nproc)
RTL_LIST   := rtl/fu.f
INCLUDE    := rtl/include
TOP        := fu_top
REDUCED    := -GTRACKS=8 -GHADRONIC=6 -GEM=4 -GMUONS=2
PNR_UNITS  ?= fu_csr fu_out fu_pv fu_esum fu_in fu_sort fu_link

.PHONY: all lint lint-verilator lint-slang elab test test-model test-unit test-top accuracy accuracy-model throughput coverage formal mutants synth pnr gate clean

all: lint elab test

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall -I$(INCLUDE) -f $(RTL_LIST) --top-module $(TOP)
	verilator --lint-only -Wall -I$(INCLUDE) -f $(RTL_LIST) --top-module $(TOP) $(REDUCED)

# Waiver: the shared localparam files are included inside each module body,
# because Verilog-2005 has no packages, so port widths name localparams that
# slang sees declared later in the body. Verilator and Yosys accept the order.
SLANG_FLAGS := --std 1364-2005 --allow-use-before-declare -I $(INCLUDE) -f $(RTL_LIST) --top $(TOP)

lint-slang:
	slang $(SLANG_FLAGS)
	slang $(SLANG_FLAGS) $(REDUCED)

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -s syn/elab.ys

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test: test-model test-unit test-top accuracy throughput

test-model:
	python3 -m unittest discover -s dv/model -p 'test_*.py'

test-unit:
	bash dv/unit/run_unit_tests.sh $(BUILD)

test-top:
	bash dv/tests/run_suite.sh $(BUILD)

accuracy:
	bash dv/accuracy/run_accuracy.sh $(BUILD)

accuracy-model:
	bash dv/accuracy/run_accuracy.sh --model-only $(BUILD)

throughput:
	bash dv/throughput/run_throughput.sh $(BUILD)

coverage:
	bash dv/coverage/run_coverage.sh $(BUILD)

formal:
	bash dv/formal/run_formal.sh $(BUILD)/formal

mutants:
	bash dv/mutants/run_mutants.sh $(BUILD) -j $(JOBS)

# -----------------------------------------------------------------------------
# Synthesis and layout
# -----------------------------------------------------------------------------
synth:
	bash syn/synth.sh $(BUILD)/synth/hierarchical
	FU_SYNTH_FLATTEN=1 bash syn/synth.sh $(BUILD)/synth/flat

# The reduced fu_top is synthesized by the layout flow for its cell count and
# the gate netlist. The units are laid out one by one at full size.
pnr:
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/orfs/config.mk \
	  WORK_HOME=$(abspath $(BUILD))/pnr synth
	status=0; for unit in $(PNR_UNITS); do \
	  FU_PNR_UNIT=$$unit bash syn/orfs/run_pnr.sh $(BUILD)/pnr || status=1; \
	done; exit $$status

gate:
	bash dv/gate/run_gate.sh $(BUILD)

clean:
	rm -rf $(BUILD)
