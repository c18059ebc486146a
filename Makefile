SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

TOP := bg_tlb_top
BUILDS := small large
IOMMU_TOP := bg_iommu_top
IOMMU_FILES := -f rtl/bg_iommu.f -f rtl/bg_iommu_check.f
L2_TOP := bg_l2_top
L2_FILES := -f rtl/bg_l2.f -f rtl/bg_l2_check.f
L2_STRESS := -GSETS=16 -GWAYS=4 -GENTRIES=4
BUILD_DIR := build

PYTHON ?= python3
JOBS ?= $(shell nproc)
MUTANT_JOBS ?= $(JOBS)
NUM_CORES ?= $(shell nproc)
FLOW_HOME ?=

MODELS := $(basename $(notdir $(wildcard model/*.m)))
PROOFS := $(basename $(notdir $(wildcard dv/formal/*.sby)))
# Whole-block runs and the two-walker reruns of the stlb jobs take most of the proof time, so they
# run outside CI. Every invariant keeps a proof in the CI set. The IOMMU read bound is the
# longest CI job, and the formal stage starts it early beside the tests.
PROOFS_EXTRA := progress progress_two_walkers progress_repeat progress_reach stlb_walkers \
  stlb_bound_walkers iommu_read_order_deep
PROOFS_CI := $(filter-out $(PROOFS_EXTRA),$(PROOFS))
# Listed first so that make -j starts them before the short jobs
PROOFS_LONG := iommu_read_bound_free

LINT_TARGETS := $(addprefix lint-,$(BUILDS))
ELAB_TARGETS := $(addprefix elab-,$(BUILDS))
SYNTH_TARGETS := $(addprefix synth-,$(BUILDS) iommu l2)
PNR_TARGETS := $(addprefix pnr-,$(BUILDS) iommu)
GATES_TARGETS := $(addprefix gates-,$(BUILDS) iommu)
MODEL_TARGETS := $(addprefix model-,$(MODELS))
FORMAL_TARGETS := $(addprefix formal-,$(PROOFS))

.PHONY: all lint elab test coverage soak formal formal-extra synth pnr model qemu mutants
.PHONY: lint-iommu elab-iommu test-iommu
.PHONY: lint-l2 lint-l2-stress elab-l2 elab-l2-stress test-l2 synth-l2
.PHONY: mutants-top mutants-top-iommu clean
.PHONY: $(LINT_TARGETS) $(ELAB_TARGETS) $(SYNTH_TARGETS) $(PNR_TARGETS) $(MODEL_TARGETS)
.PHONY: $(FORMAL_TARGETS)
.PHONY: gates $(GATES_TARGETS)

all: lint elab test

# LINT
# slang drops two of its extra warnings. A unique case keeps a default arm as the safe value for
# synthesis, and a width cast by a parameter such as SETS'(1) is a no-op only in some builds.
SLANG_WARNINGS := -Wextra -Wno-case-redundant-default -Wno-useless-cast -Werror

lint: $(LINT_TARGETS) lint-iommu lint-l2 lint-l2-stress

$(LINT_TARGETS): lint-%:
	verilator --lint-only -Wall --top-module $(TOP) rtl/bg_lint.vlt -f rtl/bg_$*.f -f rtl/bg_check.f
	slang --quiet --top $(TOP) $(SLANG_WARNINGS) -f rtl/bg_$*.f -f rtl/bg_check.f

lint-iommu:
	verilator --lint-only -Wall --top-module $(IOMMU_TOP) rtl/bg_lint.vlt $(IOMMU_FILES)
	slang --quiet --top $(IOMMU_TOP) $(SLANG_WARNINGS) $(IOMMU_FILES)

# The L2 in its build and in the stress configuration of the tests
lint-l2:
	verilator --lint-only -Wall --top-module $(L2_TOP) rtl/bg_lint.vlt $(L2_FILES)
	slang --quiet --top $(L2_TOP) $(SLANG_WARNINGS) $(L2_FILES)

lint-l2-stress:
	verilator --lint-only -Wall --top-module $(L2_TOP) $(L2_STRESS) rtl/bg_lint.vlt $(L2_FILES)
	slang --quiet --top $(L2_TOP) $(L2_STRESS) $(SLANG_WARNINGS) $(L2_FILES)

# ELABORATION
elab: $(ELAB_TARGETS) elab-iommu elab-l2 elab-l2-stress

$(ELAB_TARGETS): elab-%:
	mkdir -p $(BUILD_DIR)/elab
	yosys -q -l $(BUILD_DIR)/elab/$*.log \
	  -p 'read_slang --keep-hierarchy --top $(TOP) -f rtl/bg_$*.f; hierarchy -check -top $(TOP); script syn/elab.ys' \
	  || { tail -n 40 $(BUILD_DIR)/elab/$*.log; exit 1; }

elab-iommu:
	mkdir -p $(BUILD_DIR)/elab
	yosys -q -l $(BUILD_DIR)/elab/iommu.log \
	  -p 'read_slang --keep-hierarchy --top $(IOMMU_TOP) -f rtl/bg_iommu.f; hierarchy -check -top $(IOMMU_TOP); script syn/elab.ys' \
	  || { tail -n 40 $(BUILD_DIR)/elab/iommu.log; exit 1; }

elab-l2:
	mkdir -p $(BUILD_DIR)/elab
	yosys -q -l $(BUILD_DIR)/elab/l2.log \
	  -p 'read_slang --keep-hierarchy --top $(L2_TOP) -f rtl/bg_l2.f; hierarchy -check -top $(L2_TOP); script syn/elab.ys' \
	  || { tail -n 40 $(BUILD_DIR)/elab/l2.log; exit 1; }

elab-l2-stress:
	mkdir -p $(BUILD_DIR)/elab
	yosys -q -l $(BUILD_DIR)/elab/l2-stress.log \
	  -p 'read_slang --keep-hierarchy --top $(L2_TOP) $(L2_STRESS) -f rtl/bg_l2.f; hierarchy -check -top $(L2_TOP); script syn/elab.ys' \
	  || { tail -n 40 $(BUILD_DIR)/elab/l2-stress.log; exit 1; }

# SIMULATION
test:
	mkdir -p $(BUILD_DIR)/test
	$(PYTHON) -m pytest -n $(JOBS) -o cache_dir=$(BUILD_DIR)/test/.pytest_cache \
	  --junitxml=$(BUILD_DIR)/test/results.xml dv

test-iommu:
	mkdir -p $(BUILD_DIR)/test-iommu
	$(PYTHON) -m pytest -n $(JOBS) -o cache_dir=$(BUILD_DIR)/test-iommu/.pytest_cache \
	  --junitxml=$(BUILD_DIR)/test-iommu/results.xml dv/iommu

test-l2:
	mkdir -p $(BUILD_DIR)/test-l2
	$(PYTHON) -m pytest -n $(JOBS) -o cache_dir=$(BUILD_DIR)/test-l2/.pytest_cache \
	  --junitxml=$(BUILD_DIR)/test-l2/results.xml dv/l2

qemu:
	mkdir -p $(BUILD_DIR)/qemu
	$(PYTHON) -m pytest -o cache_dir=$(BUILD_DIR)/qemu/.pytest_cache \
	  --junitxml=$(BUILD_DIR)/qemu/results.xml dv/qemu

# COVERAGE
# The whole suite and the random regression seeds run once in coverage builds, with assertions
# and random initial state as in make test. The run leaves build/coverage/results.xml and the
# line, branch and cover-point report of the TLB block and the IOMMU.
COVERAGE_ARGS ?=

coverage:
	$(PYTHON) scripts/coverage.py --jobs $(JOBS) $(COVERAGE_ARGS)

# The two random tests on the further seeds of dv/tests/cases/soak.json, outside CI.
soak:
	mkdir -p $(BUILD_DIR)/soak
	$(PYTHON) -m pytest -n $(JOBS) -o cache_dir=$(BUILD_DIR)/soak/.pytest_cache \
	  --junitxml=$(BUILD_DIR)/soak/results.xml dv/top/soak_random.py

# FORMAL
# sby leaves a file named after the result in its work folder. Anything but PASS fails.
formal: $(addprefix formal-,$(PROOFS_LONG) $(filter-out $(PROOFS_LONG),$(PROOFS_CI)))
	@test -n "$(PROOFS_CI)" || { echo "no proofs in dv/formal/"; exit 1; }

formal-extra: $(addprefix formal-,$(PROOFS_EXTRA))

$(FORMAL_TARGETS): formal-%:
	mkdir -p $(BUILD_DIR)/formal
	sby -f -d $(BUILD_DIR)/formal/$* dv/formal/$*.sby >$(BUILD_DIR)/formal/$*.log 2>&1 \
	  || { tail -n 30 $(BUILD_DIR)/formal/$*.log; exit 1; }
	@test -f $(BUILD_DIR)/formal/$*/PASS || { echo "$*: no PASS"; exit 1; }
	@grep -h 'summary:\|DONE' $(BUILD_DIR)/formal/$*.log | tail -n 4

# EQUIVALENCE WITH RELEASE 1.0
# Outside CI. The release RTL is taken from git, so a clone with history is needed. eqy writes
# PASS only when every partition is proved, and the time limit covers the whole run. The proof
# holds up to the TLB RTL of commit f9dc10e. The satp repair after it changes the block's
# behaviour, so the target fails on later RTL and is kept for that commit's record.
RELEASE_COMMIT := ca2eadf0d67f6b5e79ddaebc72c9022a6a016844
EQUIV_JOBS ?= 2
EQUIV_TIMEOUT ?= 7200
EQUIV_TARGETS := $(addprefix equiv-release-,$(BUILDS))

# Sources and macro models of one tree, the ICG model, and the top parameters of one build
equiv_list = sed -n 's|^rtl/.*\.sv$$|$(1)/&|p' $(1)/rtl/bg_tlb.f; ls $(1)/rtl/asap7/*.sv; \
  echo $(CURDIR)/dv/gates/bg_icg_model.sv; grep '^-G' $(1)/rtl/bg_$(2).f

.PHONY: equiv-release $(EQUIV_TARGETS)

equiv-release: $(EQUIV_TARGETS)

$(EQUIV_TARGETS): equiv-release-%:
	rm -rf $(BUILD_DIR)/equiv/$*
	mkdir -p $(BUILD_DIR)/equiv/$*/release
	git archive $(RELEASE_COMMIT) rtl | tar -x -C $(BUILD_DIR)/equiv/$*/release
	{ $(call equiv_list,$(CURDIR)/$(BUILD_DIR)/equiv/$*/release,$*); } >$(BUILD_DIR)/equiv/$*/release.f
	{ $(call equiv_list,$(CURDIR),$*); } >$(BUILD_DIR)/equiv/$*/current.f
	cd $(BUILD_DIR)/equiv/$* && timeout $(EQUIV_TIMEOUT) eqy -j $(EQUIV_JOBS) -d eqy \
	  $(CURDIR)/dv/equiv/release.eqy >eqy.log 2>&1 || { tail -n 30 eqy.log; exit 1; }
	@test -f $(BUILD_DIR)/equiv/$*/eqy/PASS || { echo "$*: no PASS"; exit 1; }
	@partitions=$$(wc -l <$(BUILD_DIR)/equiv/$*/eqy/partition.list); \
	proved=$$(grep -c "Proved equivalence of partition" $(BUILD_DIR)/equiv/$*/eqy.log); \
	echo "$*: $$proved of $$partitions partitions proved"; \
	test "$$proved" -eq "$$partitions"
	@grep -h 'summary:\|DONE' $(BUILD_DIR)/equiv/$*/eqy.log

# Rows caught by a unit testbench run in CI. Rows that need a top-level test run outside it.
mutants:
	$(PYTHON) scripts/mutants.py run-all --scope unit --jobs $(MUTANT_JOBS)
	$(PYTHON) scripts/mutants.py --block iommu run-all --scope unit --jobs $(MUTANT_JOBS)

# Every IOMMU row runs against the IOMMU's top-level tests as well. Both parts run before the
# target fails, so one part's survivor does not hide the other's results.
MUTANTS_TOP_IOMMU = $(PYTHON) scripts/mutants.py --block iommu run-all --scope top \
  --jobs $(MUTANT_JOBS) --timeout 900

mutants-top:
	status=0; \
	$(PYTHON) scripts/mutants.py run-all --scope top --jobs $(MUTANT_JOBS) || status=$$?; \
	$(MUTANTS_TOP_IOMMU) || status=$$?; \
	exit $$status

mutants-top-iommu:
	$(MUTANTS_TOP_IOMMU)

# PROTOCOL MODELS
# A model that does not finish within five minutes counts as a failure.
model: $(MODEL_TARGETS)
	@test -n "$(MODELS)" || { echo "no Murphi models in model/"; exit 1; }

$(MODEL_TARGETS): model-%:
	mkdir -p $(BUILD_DIR)/model
	rumur --threads 2 --pack-state off --output $(BUILD_DIR)/model/$*.c model/$*.m
	cc -O2 -mcx16 -o $(BUILD_DIR)/model/$* $(BUILD_DIR)/model/$*.c -lpthread
	timeout 300 $(BUILD_DIR)/model/$*

# OPENROAD FLOW
ORFS = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/$*/config.mk \
  WORK_HOME=$(CURDIR)/$(BUILD_DIR)/orfs/$* NUM_CORES=$(NUM_CORES)

# Both builds are laid out whole. For a machine whose memory cannot route the large build whole,
# LAYOUT_REDUCED=1 lays it out with its two walkers and 16-entry walk cache and the small build's
# micro-TLBs and shared TLB, in a folder of its own.
LAYOUT_REDUCED ?=
LAYOUT_SIZES_small :=
LAYOUT_SIZES_iommu :=
LAYOUT_SIZES_large := $(if $(LAYOUT_REDUCED),BG_MACROS=fakeram_32x46 \
  VERILOG_TOP_PARAMS="UTLB_ENTRIES 4 STLB_SETS 32 STLB_WAYS 4 WC_ENTRIES 16 NUM_WALKERS 2")
LAYOUT_HOME = $(CURDIR)/$(BUILD_DIR)/orfs/$*$(if $(LAYOUT_SIZES_$*),-reduced)-layout
ORFS_LAYOUT = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/$*/config.mk \
  WORK_HOME=$(LAYOUT_HOME) NUM_CORES=$(NUM_CORES) $(LAYOUT_SIZES_$*)

synth: $(SYNTH_TARGETS)

$(SYNTH_TARGETS): synth-%:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME must point to the OpenROAD flow"; exit 1; }
	$(ORFS) synth
	timing=0; \
	BG_STAGE=synth $(ORFS) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl \
	  RUN_LOG_NAME_STEM=bg_timing_synth || timing=$$?; \
	$(PYTHON) scripts/flow_report.py $* --stage synth --work-home $(CURDIR)/$(BUILD_DIR)/orfs/$*; \
	exit $$timing

pnr: $(PNR_TARGETS)

$(PNR_TARGETS): pnr-%:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME must point to the OpenROAD flow"; exit 1; }
	$(ORFS_LAYOUT) finish
	timing=0; \
	BG_STAGE=final $(ORFS_LAYOUT) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl \
	  RUN_LOG_NAME_STEM=bg_timing_final || timing=$$?; \
	$(PYTHON) scripts/flow_report.py $* --work-home $(LAYOUT_HOME); \
	exit $$timing

# GATE-LEVEL SIMULATION
# Runs on the netlist that make synth-<build> or make pnr-<build> left, with the flow's cell
# models and our own macro models, and never starts a synthesis or a layout itself.
GATES_ROUTED_TARGETS := $(addprefix gates-routed-,$(BUILDS) iommu)
GATES_JOBS ?= 2
GATES_SIZES_small := small
GATES_SIZES_large := $(if $(LAYOUT_REDUCED),large-layout,large)
GATES_SIZES_iommu := iommu
GATES_DESIGN_small := bg_tlb_small
GATES_DESIGN_large := bg_tlb_large
GATES_DESIGN_iommu := bg_iommu
GATES_CHECK ?= all
GATES = $(PYTHON) dv/gates/run_gates.py $* --flow-home $(FLOW_HOME) --jobs $(GATES_JOBS) \
  --check $(GATES_CHECK)

.PHONY: gates-routed $(GATES_ROUTED_TARGETS)

gates: $(GATES_TARGETS)

$(GATES_TARGETS): gates-%:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME must point to the OpenROAD flow"; exit 1; }
	$(GATES) --work $(BUILD_DIR)/gates/$* \
	  --netlist $(BUILD_DIR)/orfs/$*/results/asap7/$(GATES_DESIGN_$*)/base/1_2_yosys.v

gates-routed: $(GATES_ROUTED_TARGETS)

$(GATES_ROUTED_TARGETS): gates-routed-%:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME must point to the OpenROAD flow"; exit 1; }
	$(GATES) --stage routed --sizes $(GATES_SIZES_$*) --work $(BUILD_DIR)/gates-routed/$* \
	  --netlist $(LAYOUT_HOME)/results/asap7/$(GATES_DESIGN_$*)/base/6_final.v

clean:
	rm -rf $(BUILD_DIR)
