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

# Equivalence of one synthesized unit with its RTL
#
# The checker refuses inputs in its own folder, so they go one folder below.
EQ_UNIT   ?= jpm_csr
EQ_BUILD  ?= $(abspath $(BUILD))/eq/$(EQ_UNIT)
EQ_LIBS    = AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
             SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123

.PHONY: eq-unit

eq-unit:
	@test -f $(SYNTH_BUILD)/$(EQ_UNIT)/$(EQ_UNIT).v || { echo "eq: run make synth-units first"; exit 1; }
	@echo "eq: $(EQ_UNIT) netlist against its RTL, in $(EQ_BUILD)"
	rm -rf $(EQ_BUILD) && mkdir -p $(EQ_BUILD)/in/lib
	for lib in $(EQ_LIBS); do \
	  src=$(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_$$lib.lib; \
	  if [ -f $$src.gz ]; then zcat $$src.gz > $(EQ_BUILD)/in/lib/$$lib.lib; else cp $$src $(EQ_BUILD)/in/lib/$$lib.lib; fi; \
	done
	gatesyn ref --top $(EQ_UNIT) -D JPM_MACROS --ignore-assertions \
	  $(foreach lib,$(EQ_LIBS),--lib $(EQ_BUILD)/in/lib/$(lib).lib) \
	  -o $(EQ_BUILD)/in/ref.v --findings $(EQ_BUILD)/in/ref.found -f rtl/jpm.f
	cp $(SYNTH_BUILD)/$(EQ_UNIT)/$(EQ_UNIT).v $(EQ_BUILD)/in/net.v
	cp -r $(SYNTH_BUILD)/$(EQ_UNIT)/stages $(EQ_BUILD)/in/stages
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(EQ_UNIT)'"; \
	  echo "verilog_design2_top: '$(EQ_UNIT)'"; \
	  printf "liberty_files: ["; sep=""; \
	  for lib in $(EQ_LIBS); do printf "%s'in/lib/%s.lib'" "$$sep" $$lib; sep=", "; done; \
	  echo "]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['i_clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: 900"; } > $(EQ_BUILD)/job.yaml
	cd $(EQ_BUILD) && eqcheck --config job.yaml > eq.log 2>&1; status=$$?; grep 'Verdict' $(EQ_BUILD)/eq.log; exit $$status
