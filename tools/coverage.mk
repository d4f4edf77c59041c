# Coverage under Verilator, included from the Makefile

VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_JOBS      ?= $(shell nproc)
COVERAGE_OPTS      ?=

# Optimization of the evaluation code, and of the code that runs once
COVERAGE_OPT_FAST  ?= -Og
COVERAGE_OPT_SLOW  ?= -O0

# Build each testbench top once with line, branch and user coverage, on every core
# The evaluation code is compiled at -Og, which still inlines Verilator's small
# helpers that take half the run time at -O0, and compiles about a third faster
# than -O1 because it skips passes that cost most on the large test coroutines.
# Construction and initial code runs once and stays at -O0, because optimizing
# it only lengthens the build.
# The entry task of each top-level test is kept out of line with no_inline_task,
# so that its code lands in a function and file of its own and compiles on a
# core of its own. Verilator flags such a task as IMPURE, because it touches the
# testbench's signals, and the warning is turned off (doc/coverage.rst).
COVERAGE_COMPILE = $(VERILATOR) --binary --timing --assert --coverage-line \
	--coverage-user --x-initial unique -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE \
	-j $(COVERAGE_JOBS) \
	--MAKEFLAGS 'OPT_FAST=$(COVERAGE_OPT_FAST) OPT_SLOW=$(COVERAGE_OPT_SLOW) OPT_GLOBAL=$(COVERAGE_OPT_FAST) OBJCACHE=$(COVERAGE_CCACHE)'

# Compile through ccache where it is installed. Every build compiles the same
# Verilator run-time files, about 20 s of processor, and the cache keeps all
# but the first build of a run from doing it again.
COVERAGE_CCACHE := $(shell command -v ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/coverage/ccache

# Run options of a test binary
COVERAGE_SEED_FMT   = +verilator+seed+{seed}
COVERAGE_RANDOM_FMT = +verilator+rand+reset+2 +verilator+seed+{seed}
COVERAGE_DATA_FMT   = +verilator+coverage+file+{file}

.PHONY: coverage

# Some tests run the top-level testbench at smaller extents or with a smaller
# snoop filter, and each size needs a build of its own, about 900 s of processor
# at -O1. Those builds would put the run well past its ten minutes on eight
# cores, so these tests run in the simulator under make test and are left out
# of the coverage figures. The shared-extent use case and directed tests at the
# default filter size stay in.
COVERAGE_SKIP = --skip-test mem_reassign --skip-test mem_smoke_extent_1k \
	--skip-test coh_use_small_filter --skip-test coh_use_small_filter_s95 \
	--skip-test coh_use_small_filter_s96 --skip-test coh_evict_rate \
	--skip-test coh_model_victim_reinstall --skip-test coh_model_victim_steal \
	--skip-test coh_model_all_ways_evicting --skip-test coh_model_same_set_back_to_back \
	--skip-test coh_one_set --skip-test coh_evict_backlog

# The further seeds of the long top-level tests repeat the stimulus of their
# first seed with other random draws, and together took about 2,000 s of
# processor under Verilator. They run in the simulator under make test, and
# their first seeds stay in the coverage run.
COVERAGE_SKIP += --skip-test link_bad_host_malformed_s41 --skip-test link_bad_host_malformed_s42 \
	--skip-test link_starve_s31 --skip-test link_starve_s32 \
	--skip-test link_starve_cap_s31 --skip-test link_starve_cap_s32 \
	--skip-test link_starve_one_s72 --skip-test link_starve_one_s73 \
	--skip-test link_starve_one_s77 --skip-test link_starve_one_s78 \
	--skip-test link_greedy_readers_s75 --skip-test link_greedy_readers_s76 \
	--skip-test mem_one_host_s7 --skip-test mem_four_hosts_s11 \
	--skip-test coh_use_s92 --skip-test coh_use_s93 \
	--skip-test coh_crash_dirty_s132 --skip-test coh_crash_dirty_s133 \
	--skip-test coh_leave_rejoin_s135 --skip-test coh_leave_rejoin_s136 \
	--skip-test coh_misbehave_s138 --skip-test coh_misbehave_s139 \
	--skip-test coh_retrain_member_s141 --skip-test coh_retrain_member_s142 \
	--skip-test coh_model_crash_queued_s144 --skip-test coh_model_crash_queued_s145 \
	--skip-test coh_model_crash_writeback_s147 --skip-test coh_model_crash_writeback_s148 \
	--skip-test coh_model_leave_snoop_s150 --skip-test coh_model_leave_snoop_s151 \
	--skip-test coh_model_leave_last_writeback_s153 --skip-test coh_model_leave_last_writeback_s154 \
	--skip-test lag_sweep_s542 --skip-test lag_sweep_s543 --skip-test lag_sweep_s544 \
	--skip-test lag_sweep_s545 --skip-test lag_sweep_s546

# The use case with leaves at two sets a slice needs a build of its own, as the
# other reduced filter sizes above
COVERAGE_SKIP += --skip-test coh_use_leave_small_filter

# The leave test of 100 rounds and the crash test with its long windows take
# 500 to 800 s of processor each. The leave and crash paths run in this run
# through coh_use_leave and the coh_model_leave_* and coh_model_crash_* tests.
COVERAGE_SKIP += --skip-test coh_leave_rejoin --skip-test coh_crash_dirty

# Builds at other parameters that reach no line, branch or cover point beyond
# the builds kept. A coverage run of every unit build showed this for six of the
# ten filter sizes (the default, 8x4, 16x4 and 1x4 reach all that the ten
# reach), for the tracker unit at 24 host trackers and for four of the seven RAM
# builds. Their tests still run in the simulator under make test.
COVERAGE_SKIP += --skip-test filter_default_size --skip-test filter_reset_default_size \
	--skip-test filter_rate --skip-test filter_sec_default_size --skip-test filter_sweep_prio \
	--skip-test filter_random_4x3 --skip-test filter_sweep_traffic_4x3 \
	--skip-test filter_one_set --skip-test filter_patrol_one_set --skip-test filter_one_way \
	--skip-test filter_fail_stop_one_set --skip-test filter_snoop_backlog \
	--skip-test trk_chain_small --skip-test trk_limits_small --skip-test trk_failstop_small \
	--skip-test trk_timeout_small --skip-test trk_random_small --skip-test trk_sweep_small \
	--skip-test common_ram --skip-test common_ram_macro_deep --skip-test common_ram_macro_table \
	--skip-test common_ram_macro_narrow

coverage: cases
	@command -v $(VERILATOR_COVERAGE) >/dev/null || { echo "coverage: $(VERILATOR_COVERAGE) not found"; exit 1; }
	$(PYTHON) scripts/run_coverage.py --build $(BUILD)/coverage --jobs $(COVERAGE_JOBS) \
		--compile "$(COVERAGE_COMPILE)" --merge "$(VERILATOR_COVERAGE)" \
		--seed-fmt "$(COVERAGE_SEED_FMT)" --random-fmt "$(COVERAGE_RANDOM_FMT)" \
		--data-fmt "$(COVERAGE_DATA_FMT)" --known dv/known_issues.list \
		--known dv/coverage/known_issues.list --details $(COVERAGE_SKIP) $(COVERAGE_OPTS)
