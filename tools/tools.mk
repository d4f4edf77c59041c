# Tool commands of the flow. Everything that names a tool lives here.

# One thread a run, because the runners start a run on every core. Poppy's own
# compile threads cost about 2 s of processor a run and gain nothing then.
SIM          ?= poppy sim --threads 1 --build-threads 1
# Mutant runs end at the 50th error, because a mutant can fail an assertion on
# every cycle and write a log of a gigabyte before the cycle watchdog
SIM_MUTANT_OPTS = --stop-after-errors 50
# Test runs keep compiled designs in a cache, keyed on the sources and options,
# because most runs of one testbench top compile the same design. It saves
# about 2 s of processor a run.
SIM_TEST_OPTS = --cache $(abspath $(or $(BUILD),build))/sim-cache
# Random initial state of a module; the runner fills in seed and module and
# repeats the second option for each further module
SIM_RANDOM_FMT = --two-state=random:{seed} --two-state-module {module}
SYNTH        ?= gatesyn
SYNTH_LINT    = gatesyn lint --top jpm_top --rules chip --no-latches -f rtl/jpm.f
VERILATOR    ?= verilator
SLANG        ?= slang
