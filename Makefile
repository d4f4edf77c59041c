# Jinan-PMC build and test

BUILD ?= build

# Python environment of the scripts
#
# Every Python step runs in a virtual environment under the build folder,
# because a system Python may be externally managed and refuse packages.
BASE_PYTHON  ?= python3
PYTHON_ENV   ?= $(abspath $(BUILD))/venv
PYTHON       ?= $(PYTHON_ENV)/bin/python
PYTHON_READY  = $(PYTHON_ENV)/.ready

include tools/tools.mk
include tools/synth.mk
include scripts/cases.mk
include tools/formal.mk
include tools/coverage.mk

.DEFAULT_GOAL := all

JOBS    ?= $(shell nproc)
# Wall-clock limit of one test run. The leave test of 100 rounds takes about
# 800 s of processor, and a loaded machine can double its wall time.
TEST_TIMEOUT ?= 3600
RTL_F    = rtl/jpm.f
TOP      = jpm_top

# Units whose share of the mutant table runs in CI
MUTANT_UNITS ?= lane,ltsm,frx,ftx,msg,dec,csr,scrub,trk,mem,ecc,coh

.PHONY: all venv lint lint-verilator lint-slang test elab model mutants clean

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: Verilator -Wall on $(TOP)"
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/jpm.vlt -f $(RTL_F)

lint-slang:
	@echo "lint: slang on $(TOP)"
	$(SLANG) --top $(TOP) -f $(RTL_F) --error-limit=50

# Make the Python environment from the pinned package list
venv: $(PYTHON_READY)

$(PYTHON_READY): scripts/requirements.txt
	@echo "venv: making $(PYTHON_ENV) with $$($(BASE_PYTHON) --version 2>&1)"
	rm -rf $(PYTHON_ENV)
	$(BASE_PYTHON) -m venv $(PYTHON_ENV)
	$(PYTHON) -m pip install --quiet --no-cache-dir --disable-pip-version-check -r scripts/requirements.txt
	touch $@

test: cases
	$(PYTHON) scripts/run_tests.py --sim "$(SIM) $(SIM_TEST_OPTS)" --random-fmt "$(SIM_RANDOM_FMT)" --build $(BUILD)/test --jobs $(JOBS) \
		--timeout $(TEST_TIMEOUT)

elab:
	@echo "elab: synthesis lint of $(TOP)"
	mkdir -p $(BUILD)/elab
	$(SYNTH_LINT) > $(BUILD)/elab/lint.log 2>&1; status=$$?; cat $(BUILD)/elab/lint.log; exit $$status

model:
	$(MAKE) -C model

mutants: $(PYTHON_READY)
	$(PYTHON) scripts/mutants.py run --units $(MUTANT_UNITS) --sim "$(SIM) $(SIM_MUTANT_OPTS)" --build $(abspath $(BUILD))/mutants --jobs $(JOBS)

clean:
	rm -rf $(BUILD)
