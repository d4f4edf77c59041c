# Synthesis and layout rules, included by the Makefile after tools.mk

SYNTH_BUILD   ?= $(BUILD)/synth
SYNTH_THREADS ?= 4
SYNTH_UNITS   ?= jpm_port jpm_dec jpm_trk jpm_mem jpm_scrub jpm_csr
SYNTH_PARAMS  ?= EXTENT_LOG2=28 DEVICE_LOG2=39
SYNTH_SCRIPT   = gatesyn tools/synth.tcl

PNR_UNIT      ?= jpm_csr
PNR_BUILD     ?= $(abspath $(BUILD))/pnr
PNR_FLOW       = $(MAKE) -C $(PNR_BUILD) -f $(FLOW_HOME)/Makefile \
                 DESIGN_CONFIG=$(abspath syn/config.mk) \
                 DESIGN_NAME=$(PNR_UNIT) \
                 OPENROAD_EXE=$(shell command -v laypnr) \
                 PNR_TOOL=laypnr \
                 SYNTH_NETLIST_FILES=$(abspath $(SYNTH_BUILD))/$(PNR_UNIT)/$(PNR_UNIT).v \
                 WORK_HOME=$(PNR_BUILD)

.PHONY: synth synth-units pnr-unit

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_BUILD)/jpm_top
	@echo "synth: jpm_top at full size ($(SYNTH_PARAMS)), log in $(SYNTH_BUILD)/jpm_top.log"
	$(SYNTH_SCRIPT) jpm_top $(SYNTH_BUILD)/jpm_top $(SYNTH_THREADS) $(SYNTH_PARAMS) \
	  > $(SYNTH_BUILD)/jpm_top.log 2>&1; status=$$?; grep '^synth:\|FLOW-04' $(SYNTH_BUILD)/jpm_top.log; exit $$status

synth-units:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@status=0; for unit in $(SYNTH_UNITS); do \
	  mkdir -p $(SYNTH_BUILD)/$$unit; \
	  echo "synth: $$unit, log in $(SYNTH_BUILD)/$$unit.log"; \
	  params=""; case $$unit in jpm_dec|jpm_scrub) params="$(SYNTH_PARAMS)";; esac; \
	  $(SYNTH_SCRIPT) $$unit $(SYNTH_BUILD)/$$unit $(SYNTH_THREADS) $$params \
	    > $(SYNTH_BUILD)/$$unit.log 2>&1 || status=1; \
	  grep '^synth:\|FLOW-04' $(SYNTH_BUILD)/$$unit.log; \
	done; exit $$status

pnr-unit:
	@test -f $(SYNTH_BUILD)/$(PNR_UNIT)/$(PNR_UNIT).v || { echo "pnr: run make synth-units first"; exit 1; }
	@mkdir -p $(PNR_BUILD)
	@echo "pnr: $(PNR_UNIT) to global route, log in $(PNR_BUILD)/logs"
	$(PNR_FLOW) grt
