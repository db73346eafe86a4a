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
PNR_UNITS  ?= fu_csr fu_out fu_pv fu_esum fu_in fu_sort fu_link
VTX_LIST   := rtl/fu_vtx.f
VTX_TOP    := fu_vtx_top
CHECK_JOBS_CORRELATOR := $(shell cores=$$(nproc); echo $$(( cores > 2 ? cores * 3 / 8 : 1 )))
CHECK_JOBS_JET        := $(CHECK_JOBS_CORRELATOR)
CHECK_JOBS_VTX        := $(shell cores=$$(nproc); echo $$(( cores > 5 ? cores - 2 * (cores * 3 / 8) : 1 )))

# Reduced build, from the name and value pairs of syn/reduced.mk
include syn/reduced.mk
name_value = $(if $(1),$(firstword $(1))=$(word 2,$(1)) $(call name_value,$(wordlist 3,$(words $(1)),$(1))))
REDUCED    := $(addprefix -G,$(call name_value,$(FU_REDUCED_PARAMS)))

.PHONY: all check check-correlator check-vtx check-jet clean
.PHONY: lint lint-correlator lint-verilator lint-slang elab elab-correlator test test-correlator test-model
.PHONY: test-unit test-top test-reduced accuracy accuracy-model throughput coverage coverage-correlator formal
.PHONY: formal-correlator mutants mutants-correlator synth synth-correlator pnr pnr-correlator pnr-synth
.PHONY: pnr-units gate gate-correlator
.PHONY: vtx-lint vtx-elab vtx-test vtx-test-model vtx-test-unit vtx-test-top vtx-two-modes vtx-accuracy
.PHONY: vtx-accuracy-model vtx-throughput vtx-coverage vtx-formal vtx-mutants vtx-synth vtx-pnr vtx-pnr-synth
.PHONY: vtx-gate
.PHONY: jet-lint jet-elab jet-test jet-test-model jet-test-unit jet-test-top jet-test-reduced jet-accuracy
.PHONY: jet-throughput jet-coverage jet-formal jet-mutants jet-synth jet-pnr jet-pnr-synth
.PHONY: jet-gate

all: lint elab test

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------
# The three blocks run side by side, the correlator and the jet engine with
# three eighths of the cores each and the vertex finder with the rest, and each
# block's steps run in order.
CHECK_STEPS     := lint elab test coverage formal mutants
JET_CHECK_STEPS := $(CHECK_STEPS)

check:
	$(MAKE) -j3 --output-sync=recurse check-correlator check-vtx check-jet

check-correlator:
	$(MAKE) -j1 JOBS=$(CHECK_JOBS_CORRELATOR) $(addsuffix -correlator,$(CHECK_STEPS))

check-vtx:
	$(MAKE) -j1 JOBS=$(CHECK_JOBS_VTX) $(addprefix vtx-,$(CHECK_STEPS))

check-jet:
	$(MAKE) -j1 JOBS=$(CHECK_JOBS_JET) $(addprefix jet-,$(JET_CHECK_STEPS))

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-correlator vtx-lint jet-lint

lint-correlator: lint-verilator lint-slang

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
elab: elab-correlator vtx-elab jet-elab

elab-correlator:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -s syn/elab.ys

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test: test-correlator vtx-test jet-test

test-correlator: test-model test-unit test-top test-reduced accuracy throughput

test-model:
	python3 -m unittest discover -s dv/model -p 'test_*.py'

test-unit:
	bash dv/unit/run_unit_tests.sh $(BUILD)

test-top:
	FU_JOBS=$(JOBS) bash dv/tests/run_suite.sh $(BUILD)

test-reduced:
	FU_SIZES="$(REDUCED:-G%=%)" FU_JOBS=$(JOBS) bash dv/tests/run_suite.sh $(BUILD)/reduced

accuracy:
	bash dv/accuracy/run_accuracy.sh $(BUILD)

accuracy-model:
	bash dv/accuracy/run_accuracy.sh --model-only $(BUILD)

throughput:
	bash dv/throughput/run_throughput.sh $(BUILD)

coverage: coverage-correlator vtx-coverage jet-coverage

coverage-correlator:
	bash dv/coverage/run_coverage.sh correlator $(BUILD)/coverage

formal: formal-correlator vtx-formal jet-formal

formal-correlator:
	bash dv/formal/run_formal.sh $(BUILD)/formal

mutants: mutants-correlator vtx-mutants jet-mutants

mutants-correlator:
	bash dv/mutants/run_mutants.sh $(BUILD) -j $(JOBS)

# -----------------------------------------------------------------------------
# Synthesis and layout
# -----------------------------------------------------------------------------
# Every block is synthesized at full size, side by side, and the target fails
# when any of them misses a target.
synth:
	$(MAKE) -k -j3 --output-sync=target synth-correlator vtx-synth jet-synth

synth-correlator:
	bash syn/synth.sh $(BUILD)/synth/hierarchical
	FU_SYNTH_FLATTEN=1 bash syn/synth.sh $(BUILD)/synth/flat

# Every block is laid out at its reduced size, whole where that build is under
# 40,000 cells and otherwise unit by unit (syn/orfs/run_layouts.sh).
pnr:
	bash syn/orfs/run_layouts.sh $(BUILD)/pnr

pnr-correlator:
	bash syn/orfs/run_layouts.sh $(BUILD)/pnr correlator

pnr-synth:
	bash syn/orfs/run_pnr.sh --synth $(BUILD)/pnr_synth

pnr-units:
	status=0; for unit in $(PNR_UNITS); do \
	  FU_PNR_UNIT=$$unit bash syn/orfs/run_pnr.sh $(BUILD)/pnr_units || status=1; \
	done; exit $$status

# Each block's synthesized netlist from the layout flow, after make pnr-synth,
# make vtx-pnr-synth and make jet-pnr-synth, side by side
gate:
	$(MAKE) -k -j3 --output-sync=target gate-correlator vtx-gate jet-gate

gate-correlator:
	bash dv/gate/run_gate.sh $(BUILD)

# -----------------------------------------------------------------------------
# Vertex finder
# -----------------------------------------------------------------------------
vtx-lint:
	verilator --lint-only -Wall -I$(INCLUDE) -f $(VTX_LIST) --top-module $(VTX_TOP)
	slang --std 1364-2005 --allow-use-before-declare -I $(INCLUDE) -f $(VTX_LIST) --top $(VTX_TOP)

vtx-elab:
	mkdir -p $(BUILD)/vtx_elab
	yosys -q -l $(BUILD)/vtx_elab/elab.log -s syn/vtx_elab.ys

vtx-test: vtx-test-model vtx-test-unit vtx-test-top vtx-two-modes vtx-accuracy vtx-throughput

vtx-test-model:
	python3 -m unittest discover -s dv/vtx/model -p 'test_*.py'

vtx-test-unit:
	bash dv/vtx/unit/run_hist_tb.sh $(BUILD)/vtx_unit

vtx-test-top:
	bash dv/vtx/run_suite.sh $(JOBS) $(BUILD)/vtx_tb

vtx-two-modes:
	bash dv/vtx/run_two_modes.sh $(BUILD)/vtx_two_modes

vtx-accuracy:
	VTX_JOBS=$(JOBS) bash dv/vtx/accuracy/run_accuracy.sh $(BUILD)/vtx_accuracy

vtx-accuracy-model:
	VTX_JOBS=$(JOBS) bash dv/vtx/accuracy/run_accuracy.sh --model-only $(BUILD)/vtx_accuracy

vtx-throughput:
	VTX_JOBS=$(JOBS) bash dv/vtx/throughput/run_throughput.sh $(BUILD)/vtx_throughput

vtx-coverage:
	FU_COVERAGE_JOBS=$(JOBS) bash dv/coverage/run_coverage.sh vtx $(BUILD)/vtx_coverage

vtx-formal:
	FORMAL_JOBS=$(JOBS) bash dv/formal/run_formal.sh $(BUILD)/vtx_formal dv/vtx/formal

vtx-mutants:
	bash dv/vtx/mutants/run_vtx_mutants.sh $(BUILD)/vtx_mutants -j $(JOBS)

VTX_SYNTH := FU_SYNTH_TOP=$(VTX_TOP) FU_SYNTH_FILELIST=$(VTX_LIST) FU_SYNTH_CELL_LIMIT=45000 \
             FU_SYNTH_FLOP_LIMIT=10000 FU_SYNTH_TARGET=vtx-synth

vtx-synth:
	$(VTX_SYNTH) bash syn/synth.sh $(BUILD)/vtx_synth/hierarchical
	$(VTX_SYNTH) FU_SYNTH_FLATTEN=1 bash syn/synth.sh $(BUILD)/vtx_synth/flat

vtx-pnr:
	bash syn/orfs/run_layouts.sh $(BUILD)/pnr vtx

vtx-pnr-synth:
	FU_PNR_CONFIG=syn/orfs/vtx_config.mk bash syn/orfs/run_pnr.sh --synth $(BUILD)/vtx_pnr_synth

vtx-gate:
	bash dv/gate/run_vtx_gate.sh $(BUILD)

# -----------------------------------------------------------------------------
# Jet and missing-energy engine
# -----------------------------------------------------------------------------
JET_LIST          := rtl/fu_jet.f
JET_TOP           := fu_jet_top
include syn/jet_reduced.mk
JET_REDUCED_SIZES := $(call name_value,$(FU_JET_REDUCED_PARAMS))
JET_REDUCED       := $(addprefix -G,$(JET_REDUCED_SIZES))
JET_SLANG_FLAGS   := --std 1364-2005 --allow-use-before-declare -I $(INCLUDE) -f $(JET_LIST) --top $(JET_TOP)

jet-lint:
	verilator --lint-only -Wall -I$(INCLUDE) -f $(JET_LIST) --top-module $(JET_TOP)
	verilator --lint-only -Wall -I$(INCLUDE) -f $(JET_LIST) --top-module $(JET_TOP) $(JET_REDUCED)
	slang $(JET_SLANG_FLAGS)
	slang $(JET_SLANG_FLAGS) $(JET_REDUCED)

JET_READ := read_slang --allow-use-before-declare -I $(INCLUDE) -f $(JET_LIST) --top $(JET_TOP)

jet-elab:
	mkdir -p $(BUILD)/jet_elab
	yosys -q -l $(BUILD)/jet_elab/elab.log -p '$(JET_READ); script syn/jet_elab.ys'
	yosys -q -l $(BUILD)/jet_elab/elab_reduced.log -p '$(JET_READ) $(JET_REDUCED); script syn/jet_elab.ys'

jet-test: jet-test-model jet-test-unit jet-test-top jet-test-reduced jet-accuracy jet-throughput

jet-test-model:
	python3 dv/jet/model/test_jet_model.py

jet-test-unit:
	bash dv/jet/unit/run_seed_tb.sh $(BUILD)/jet_unit/seed

jet-test-top:
	bash dv/jet/run_suite.sh $(JOBS) $(BUILD)/jet_tb

jet-test-reduced:
	env $(addprefix JET_,$(JET_REDUCED_SIZES)) bash dv/jet/run_suite.sh $(JOBS) $(BUILD)/jet_tb_reduced

jet-accuracy:
	JET_JOBS=$(JOBS) bash dv/jet/accuracy/run_jet_accuracy.sh $(BUILD)/jet_accuracy

jet-throughput:
	JET_JOBS=$(JOBS) bash dv/jet/throughput/run_jet_throughput.sh $(BUILD)/jet_throughput

jet-coverage:
	FU_COVERAGE_JOBS=$(JOBS) bash dv/coverage/run_coverage.sh jet $(BUILD)/jet_coverage

jet-formal:
	FORMAL_JOBS=$(JOBS) bash dv/formal/run_formal.sh $(BUILD)/jet_formal dv/jet/formal

jet-mutants:
	bash dv/jet/mutants/run_jet_mutants.sh $(BUILD)/jet_mutants -j $(JOBS)

JET_SYNTH := FU_SYNTH_TOP=$(JET_TOP) FU_SYNTH_FILELIST=$(JET_LIST) FU_SYNTH_CELL_LIMIT=65000 \
             FU_SYNTH_FLOP_LIMIT=14000 FU_SYNTH_TARGET=jet-synth

jet-synth:
	$(JET_SYNTH) bash syn/synth.sh $(BUILD)/jet_synth/hierarchical
	$(JET_SYNTH) FU_SYNTH_FLATTEN=1 bash syn/synth.sh $(BUILD)/jet_synth/flat

jet-pnr:
	bash syn/orfs/run_layouts.sh $(BUILD)/pnr jet

jet-pnr-synth:
	FU_PNR_CONFIG=syn/orfs/jet_config.mk bash syn/orfs/run_pnr.sh --synth $(BUILD)/jet_pnr_synth

jet-gate:
	bash dv/gate/run_jet_gate.sh $(BUILD)

clean:
	rm -rf $(BUILD)
