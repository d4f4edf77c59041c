# Coverage under Verilator, included from the Makefile

VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_JOBS      ?= 4
COVERAGE_OPTS      ?=

# Build each testbench top with line, branch and user coverage
# The model is compiled without optimization. The tests are short, so the C++
# build dominates, and at the default level the lane loop testbench took over
# 30 minutes to build where -O0 took 3.
COVERAGE_COMPILE = $(VERILATOR) --binary --timing --assert --coverage-line \
	--coverage-user --x-initial unique -Wno-fatal -Wno-lint -Wno-style -j 1 \
	--MAKEFLAGS 'OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0'

# Run options of a test binary
COVERAGE_SEED_FMT   = +verilator+seed+{seed}
COVERAGE_RANDOM_FMT = +verilator+rand+reset+2 +verilator+seed+{seed}
COVERAGE_DATA_FMT   = +verilator+coverage+file+{file}

.PHONY: coverage

coverage: cases
	python3 scripts/run_coverage.py --build $(BUILD)/coverage --jobs $(COVERAGE_JOBS) \
		--compile "$(COVERAGE_COMPILE)" --merge "$(VERILATOR_COVERAGE)" \
		--seed-fmt "$(COVERAGE_SEED_FMT)" --random-fmt "$(COVERAGE_RANDOM_FMT)" \
		--data-fmt "$(COVERAGE_DATA_FMT)" $(COVERAGE_OPTS)
