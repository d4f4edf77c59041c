# Tool commands of the flow. Everything that names a tool lives here.

SIM          ?= poppy sim
SIM_RANDOM    = --two-state=random:$(1) --two-state-module $(2)
SYNTH        ?= gatesyn
SYNTH_LINT    = gatesyn lint --top jpm_top --rules chip --no-latches -f rtl/jpm.f
VERILATOR    ?= verilator
SLANG        ?= slang
