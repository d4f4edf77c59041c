# Synthesis and layout rules, included by the Makefile after tools.mk

SYNTH_BUILD   ?= $(BUILD)/synth
SYNTH_THREADS ?= 4
SYNTH_UNITS   ?= jpm_port jpm_dec jpm_trk jpm_mem jpm_scrub jpm_csr
SYNTH_PARAMS  ?= EXTENT_LOG2=28 DEVICE_LOG2=39
SYNTH_CACHE   ?= $(abspath $(or $(BUILD),build))/synth-cache
SYNTH_SCRIPT   = SYNTH_CACHE=$(SYNTH_CACHE) gatesyn tools/synth.tcl

.PHONY: synth synth-units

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

# Layout of the design block by block
#
# Each block of syn/blocks.mk is synthesized alone, cut from its boxed
# children, taken through the router to a routed and filled layout at both
# corners, and proved equal to its RTL. The checker refuses inputs in its own
# folder, so they go one folder below.
#
# The router aligns the virtual clock of the port delays with the arrival of
# the clock at the block's registers (align_ports.tcl after the floorplan), so
# that the ports are timed against neighbours on the same tree.
#
# The flow is called three times, because two of its constraint files have no
# rule of their own and must exist before the final target is asked for. From
# the second call on the synthesized netlist is marked old, or the flow would
# copy it again and redo every stage.

include syn/blocks.mk

LAYOUT_BUILD   ?= $(abspath $(or $(BUILD),build))/layout
LAYOUT_THREADS ?= 2
LAYOUT_JOBS    ?= 2
LAYOUT_MAX_CELLS = 40000
ROUTER          = $(shell command -v laypnr)
CELL_LIBS       = AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
                  SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123
MACRO_LIBS      = fakeram7_64x256 fakeram7_128x64 fakeram7_256x256 fakeram7_2048x39 fakeregfile_128x64
RTL_FILES       = $(shell cat rtl/jpm.f)
comma          := ,

# Name a block's module and files
block_module = $(or $($(1)_MODULE),$(1))
block_design = $(if $($(1)_CUT),$(call block_module,$(1))_part,$(call block_module,$(1)))
block_netlist = $(LAYOUT_BUILD)/$(1)/net/$(call block_design,$(1)).v
block_results = $(LAYOUT_BUILD)/$(1)/flow/results/asap7/jpm/base

.PHONY: pnr pnr-check eq-blocks FORCE

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@echo "pnr: blocks $(LAYOUT_BLOCKS), $(LAYOUT_JOBS) at a time, in $(LAYOUT_BUILD)"
	-$(MAKE) -k -j$(LAYOUT_JOBS) $(foreach block,$(LAYOUT_BLOCKS),eq-$(block))
	$(MAKE) pnr-check

pnr-check: $(PYTHON_READY)
	$(PYTHON) scripts/check_layout.py --build $(LAYOUT_BUILD) --table $(LAYOUT_BUILD)/table.rst \
	  $(addprefix --stand-in ,$(LAYOUT_STAND_INS)) \
	  $(LAYOUT_BLOCKS)

# Copy the cell libraries in the form the checker reads
$(LAYOUT_BUILD)/lib/.done:
	mkdir -p $(LAYOUT_BUILD)/lib
	for lib in $(CELL_LIBS); do \
	  src=$(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_$$lib.lib; \
	  if [ -f $$src.gz ]; then zcat $$src.gz > $(LAYOUT_BUILD)/lib/$$lib.lib; else cp $$src $(LAYOUT_BUILD)/lib/$$lib.lib; fi; \
	done
	for lib in $(MACRO_LIBS); do cp $(FLOW_HOME)/platforms/asap7/lib/NLDM/$$lib.lib $(LAYOUT_BUILD)/lib/; done
	touch $@

define layout_block

.PHONY: synth-$(1) pnr-$(1) eq-$(1)
synth-$(1): $(call block_netlist,$(1))
pnr-$(1): $(call block_results,$(1))/6_final.v
eq-$(1): $(LAYOUT_BUILD)/$(1)/eq/verdict

# Record the block's module, parameters and cut, and touch the record only
# when they change, so that an edit of syn/blocks.mk redoes just that block
$(LAYOUT_BUILD)/$(1)/settings: FORCE
	@mkdir -p $(LAYOUT_BUILD)/$(1)
	@echo "module $(call block_module,$(1)) params $($(1)_PARAMS) cut $($(1)_CUT)" > $$@.new
	@cmp -s $$@.new $$@ && rm $$@.new || mv $$@.new $$@

# Synthesize the block with its children boxed
$(LAYOUT_BUILD)/$(1)/synth/$(call block_module,$(1)).v: $(RTL_FILES) syn/jpm_top.sdc tools/synth.tcl $(LAYOUT_BUILD)/$(1)/settings
	@mkdir -p $(LAYOUT_BUILD)/$(1)/synth
	@echo "pnr: synthesizing $(1), log in $(LAYOUT_BUILD)/$(1)/synth.log"
	gatesyn tools/synth.tcl $(call block_module,$(1)) $(LAYOUT_BUILD)/$(1)/synth $(LAYOUT_THREADS) \
	  $($(1)_PARAMS) $(addprefix box:,$($(1)_CUT)) > $(LAYOUT_BUILD)/$(1)/synth.log 2>&1; \
	  status=$$$$?; grep '^synth:\|FLOW-04' $(LAYOUT_BUILD)/$(1)/synth.log; \
	  sed -n -e '/FLOW-040/s/.* met with \([0-9]*\) ps to spare.*/synth: setup slack, estimate, \1 ps/p' \
	    -e '/FLOW-040/s/.* missed by \([0-9]*\) ps.*/synth: setup slack, estimate, -\1 ps/p' \
	    $(LAYOUT_BUILD)/$(1)/synth.log > $(LAYOUT_BUILD)/$(1)/synth.rpt; \
	  grep '^synth: cells \|^synth: worst setup slack, ideal clock' $(LAYOUT_BUILD)/$(1)/synth.log >> $(LAYOUT_BUILD)/$(1)/synth.rpt; \
	  { echo "rtl $$$$(git log -1 --format=%h -- rtl)"; git diff --quiet HEAD -- rtl || echo "rtl modified"; } \
	    > $(LAYOUT_BUILD)/$(1)/rtl_commit; \
	  exit $$$$status

# Cut the boxed children out of the netlist
$(call block_netlist,$(1)): $(LAYOUT_BUILD)/$(1)/synth/$(call block_module,$(1)).v syn/cut_netlist.py $(LAYOUT_BUILD)/lib/.done | $(PYTHON_READY)
	@mkdir -p $(LAYOUT_BUILD)/$(1)/net
ifneq ($($(1)_CUT),)
	gatesyn json $(foreach lib,$(CELL_LIBS) $(MACRO_LIBS),--lib $(LAYOUT_BUILD)/lib/$(lib).lib) \
	  --top $(call block_module,$(1)) -o $(LAYOUT_BUILD)/$(1)/net/$(1).json $$<
	$(PYTHON) syn/cut_netlist.py $(LAYOUT_BUILD)/$(1)/net/$(1).json --top $(call block_module,$(1)) \
	  --part $$@ --whole $(LAYOUT_BUILD)/$(1)/net/whole.v --report $(LAYOUT_BUILD)/$(1)/net/cut.rpt
else
	cp $$< $$@
endif

# Place, route and fill the block
$(call block_results,$(1))/6_final.v: $(call block_netlist,$(1)) syn/config.mk syn/jpm_top.sdc syn/corner_modes.tcl syn/time_reset.tcl syn/report_layout.tcl syn/report_corners.tcl tools/align_ports.tcl $($(1)_POST_PDN)
	@cells=$$$$(sed -n 's/^synth: cells //p; s/^cells //p' $(LAYOUT_BUILD)/$(1)/synth.rpt $(LAYOUT_BUILD)/$(1)/net/cut.rpt 2>/dev/null | tail -n 1); \
	  echo "pnr: $(1) has $$$$cells cells to lay out"; \
	  test -n "$$$$cells" && test $$$$cells -le $(LAYOUT_MAX_CELLS) || \
	  { echo "pnr: $(1) is over the $(LAYOUT_MAX_CELLS) cells of one layout, so it is not laid out"; exit 1; }
	@rm -rf $(LAYOUT_BUILD)/$(1)/flow $(LAYOUT_BUILD)/$(1)/flow.log && mkdir -p $(LAYOUT_BUILD)/$(1)/flow
	@echo "pnr: laying out $(1), log in $(LAYOUT_BUILD)/$(1)/flow.log"
	status=0; keep=""; for target in $(call block_results,$(1))/2_1_floorplan.odb $(call block_results,$(1))/5_1_grt.odb finish; do \
	  env MAKEFLAGS= MFLAGS= make -C $(LAYOUT_BUILD)/$(1)/flow -f $(FLOW_HOME)/Makefile $$$$keep \
	    DESIGN_CONFIG=$(abspath syn/config.mk) \
	    DESIGN_NAME=$(call block_design,$(1)) \
	    SYNTH_NETLIST_FILES=$(call block_netlist,$(1)) \
	    OPENROAD_EXE=$(ROUTER) \
	    WORK_HOME=$(LAYOUT_BUILD)/$(1)/flow \
	    NUM_CORES=$(LAYOUT_THREADS) \
	    POST_FLOORPLAN_TCL=$(abspath tools/align_ports.tcl) \
	    $(if $($(1)_UTILIZATION),CORE_UTILIZATION=$($(1)_UTILIZATION)) \
	    $(if $($(1)_HOLD_MARGIN),HOLD_SLACK_MARGIN=$($(1)_HOLD_MARGIN)) \
	    $(if $($(1)_DIE_AREA),DIE_AREA="$($(1)_DIE_AREA)" CORE_AREA="$($(1)_CORE_AREA)") \
	    $(if $($(1)_POST_PDN),POST_PDN_TCL=$(abspath $($(1)_POST_PDN))) \
	    $$$$target >> $(LAYOUT_BUILD)/$(1)/flow.log 2>&1 || { status=1; break; }; \
	  keep="-o $(call block_results,$(1))/1_2_yosys.v -o $(call block_results,$(1))/1_2_yosys.sdc"; \
	done; \
	grep '^corners:\|^layout:\|^reset:\|^hold:\|^guard:' $(LAYOUT_BUILD)/$(1)/flow.log; \
	test $$$$status -eq 0 || { tail -n 20 $(LAYOUT_BUILD)/$(1)/flow.log; rm -f $$@; exit $$$$status; }

# Keep a layout whose netlist synthesis gives again, byte for byte
#
# The block is synthesized again from the tree as it is now. Where the netlist
# is the same and no layout setting is newer than the layout, the netlist and
# the routed result are marked current, so that make keeps the layout and
# proves it again against the RTL of the tree. Otherwise nothing is touched,
# and make lays the block out again.
.PHONY: recheck-$(1)
recheck-$(1): $(LAYOUT_BUILD)/$(1)/settings $(LAYOUT_BUILD)/lib/.done
	@test -f $(call block_results,$(1))/6_final.v || { echo "recheck: $(1) has no routed layout"; exit 1; }
	@rm -rf $(LAYOUT_BUILD)/$(1)/recheck && mkdir -p $(LAYOUT_BUILD)/$(1)/recheck
	@gatesyn tools/synth.tcl $(call block_module,$(1)) $(LAYOUT_BUILD)/$(1)/recheck $(LAYOUT_THREADS) \
	  $($(1)_PARAMS) $(addprefix box:,$($(1)_CUT)) > $(LAYOUT_BUILD)/$(1)/recheck.log 2>&1 || \
	  { echo "recheck: synthesis of $(1) failed, log in $(LAYOUT_BUILD)/$(1)/recheck.log"; exit 1; }
	@final=$(call block_results,$(1))/6_final.v; \
	newer=$$$$(find syn/config.mk syn/jpm_top.sdc syn/corner_modes.tcl syn/time_reset.tcl syn/report_layout.tcl \
	  syn/report_corners.tcl tools/align_ports.tcl $($(1)_POST_PDN) -newer $$$$final); \
	if ! cmp -s $(LAYOUT_BUILD)/$(1)/recheck/$(call block_module,$(1)).v \
	    $(LAYOUT_BUILD)/$(1)/synth/$(call block_module,$(1)).v; then \
	  echo "recheck: $(1) synthesizes to another netlist, so it is laid out again"; \
	elif [ -n "$$$$newer" ]; then \
	  echo "recheck: $(1) has the same netlist, but $$$$newer changed, so it is laid out again"; \
	else \
	  echo "same netlist at rtl $$$$(git log -1 --format=%h -- rtl)" >> $(LAYOUT_BUILD)/$(1)/rtl_commit; \
	  git diff --quiet HEAD -- rtl || echo "rtl modified" >> $(LAYOUT_BUILD)/$(1)/rtl_commit; \
	  touch $(LAYOUT_BUILD)/$(1)/synth/$(call block_module,$(1)).v; sleep 1; \
	  touch $(LAYOUT_BUILD)/$(1)/net/*; sleep 1; touch $$$$final; \
	  echo "recheck: $(1) has the same netlist, so its layout is kept and proved again"; \
	fi

# Prove the routed block equal to its RTL
$(LAYOUT_BUILD)/$(1)/eq/verdict: $(call block_results,$(1))/6_final.v $(if $($(1)_EQ_FLAT),syn/flatten_part.py) | $(PYTHON_READY)
	@echo "pnr: proving the routed $(1) equal to its RTL, log in $(LAYOUT_BUILD)/$(1)/eq/eq.log"
	rm -rf $(LAYOUT_BUILD)/$(1)/eq && mkdir -p $(LAYOUT_BUILD)/$(1)/eq/in/lib
	cp $(foreach lib,$(CELL_LIBS) $(MACRO_LIBS),$(LAYOUT_BUILD)/lib/$(lib).lib) $(LAYOUT_BUILD)/$(1)/eq/in/lib/
	gatesyn ref --top $(call block_module,$(1)) -D JPM_MACROS --ignore-assertions \
	  $(addprefix -G ,$($(1)_PARAMS)) \
	  $(if $($(1)_CUT),--boxes-by-parameters $(addprefix --blackbox ,$($(1)_CUT))) \
	  $(foreach lib,$(CELL_LIBS) $(MACRO_LIBS),--lib $(LAYOUT_BUILD)/$(1)/eq/in/lib/$(lib).lib) \
	  -o $(LAYOUT_BUILD)/$(1)/eq/in/ref.v --findings $(LAYOUT_BUILD)/$(1)/eq/in/ref.found -f rtl/jpm.f
	cp $$< $(LAYOUT_BUILD)/$(1)/eq/in/net.v
	$(if $($(1)_CUT),cp $(LAYOUT_BUILD)/$(1)/net/whole.v $(LAYOUT_BUILD)/$(1)/eq/in/whole.v)
	$(if $($(1)_EQ_FLAT),$(PYTHON) syn/flatten_part.py --whole $(LAYOUT_BUILD)/$(1)/net/whole.v --part $$< \
	  --top $(call block_module,$(1)) -o $(LAYOUT_BUILD)/$(1)/eq/in/flat.v)
	cp -r $(LAYOUT_BUILD)/$(1)/synth/stages $(LAYOUT_BUILD)/$(1)/eq/in/stages
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - [$(if $($(1)_EQ_FLAT),'in/flat.v',$(if $($(1)_CUT),'in/whole.v'$(comma) )'in/net.v'), 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(call block_module,$(1))'"; \
	  echo "verilog_design2_top: '$(call block_module,$(1))'"; \
	  printf "liberty_files: ["; sep=""; \
	  for lib in $(CELL_LIBS) $(MACRO_LIBS); do printf "%s'in/lib/%s.lib'" "$$$$sep" $$$$lib; sep=", "; done; \
	  echo "]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['i_clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(LAYOUT_THREADS)"; \
	  echo "budget_wall_s: $(or $($(1)_EQ_BUDGET),1800)"; } > $(LAYOUT_BUILD)/$(1)/eq/job.yaml
	cd $(LAYOUT_BUILD)/$(1)/eq && job="every state"; if [ -n "$($(1)_EQ_FROM_RESET)" ]; then \
	    echo "pnr: $(1) is proved from reset only" > eq.log; status=2; \
	  else \
	    eqcheck --config job.yaml > eq.log 2>&1; status=$$$$?; \
	  fi; \
	  if [ $$$$status -eq 2 ]; then \
	    echo "pnr: no answer from every start state, so again from reset"; job="from reset"; \
	    { cat job.yaml; echo "reset: {i_rst_n: 0}"; echo "reset_cycles: 2"; \
	      $(if $($(1)_EQ_UNSET),echo "unset_registers: $($(1)_EQ_UNSET)";) } > job_reset.yaml; \
	    eqcheck --config job_reset.yaml > eq_reset.log 2>&1; status=$$$$?; cp eq_reset.log eq.log; \
	  fi; \
	  { echo "exit $$$$status"; echo "job $$$$job"; grep 'Verdict: ' eq.log; } > verdict.tmp; \
	  mv verdict.tmp verdict; cat verdict

endef

$(foreach block,$(LAYOUT_BLOCKS),$(eval $(call layout_block,$(block))))
# Simulation of the synthesized netlist
#
# The netlist is built at the testbench's sizes, which are smaller than the
# full ones, and runs with the kit's cell models and the macro models of the
# unit tests. The testbench sets the sizes by parameter, so the netlist gets
# them declared, unused, in its header.

NETSIM_BUILD   ?= $(abspath $(or $(BUILD),build))/netsim
NETSIM_PARAMS   = EXTENT_LOG2=12 DEVICE_LOG2=23 FILTER_SETS=512 FILTER_WAYS=8
NETSIM_TEST    ?= mem_smoke
NETSIM_SEED    ?= 1
NETSIM_THREADS ?= 4
CELL_MODELS     = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)
NETSIM_FILES    = -nospecify $(CELL_MODELS) dv/unit/common/asap7_macro_models.sv \
                  $(filter %_pkg.sv,$(RTL_FILES)) $(NETSIM_BUILD)/jpm_top_sim.v
NETSIM_TB_LIST  = $(NETSIM_BUILD)/tb_files.f

.PHONY: sim-netlist sim-netlist-reset

# List the top-level testbench for the netlist
#
# The occupancy probe and the RAM flips of the specification tests reach into
# the RTL hierarchy, which the netlist does not keep. dv/gate stands in for the
# probe, and JPM_NETLIST turns each flip into a failure of its test.
$(NETSIM_TB_LIST): dv/tb/files.f
	@mkdir -p $(NETSIM_BUILD)
	{ echo "+define+JPM_NETLIST"; sed 's#^dv/tb/jpm_tb_probe.sv$$#dv/gate/jpm_tb_probe.sv#' dv/tb/files.f; } > $@
	grep -qx 'dv/gate/jpm_tb_probe.sv' $@

$(NETSIM_BUILD)/jpm_top/jpm_top.v: $(RTL_FILES) syn/jpm_top.sdc tools/synth.tcl
	@mkdir -p $(NETSIM_BUILD)/jpm_top
	@echo "netsim: synthesizing jpm_top at $(NETSIM_PARAMS), log in $(NETSIM_BUILD)/synth.log"
	$(SYNTH_SCRIPT) jpm_top $(NETSIM_BUILD)/jpm_top $(NETSIM_THREADS) $(NETSIM_PARAMS) \
	  > $(NETSIM_BUILD)/synth.log 2>&1; status=$$?; grep '^synth:\|FLOW-04' $(NETSIM_BUILD)/synth.log; exit $$status

$(NETSIM_BUILD)/jpm_top_sim.v: $(NETSIM_BUILD)/jpm_top/jpm_top.v
	header=$$(printf 'parameter int %s, ' $(NETSIM_PARAMS) | sed 's/, $$//'); \
	  sed "s/^module jpm_top(/module jpm_top #($$header) (/" $< > $@
	grep -q '^module jpm_top #(' $@

sim-netlist: $(NETSIM_BUILD)/jpm_top_sim.v $(NETSIM_TB_LIST)
	@echo "netsim: $(NETSIM_TEST) on the netlist, log in $(NETSIM_BUILD)/$(NETSIM_TEST).log"
	$(SIM) $(NETSIM_FILES) -f $(NETSIM_TB_LIST) --top tb_top --seed $(NETSIM_SEED) +test=$(NETSIM_TEST) \
	  > $(NETSIM_BUILD)/$(NETSIM_TEST).log 2>&1; status=$$?; tail -n 5 $(NETSIM_BUILD)/$(NETSIM_TEST).log; \
	  echo "netsim: $(NETSIM_TEST) exit $$status"; exit $$status

sim-netlist-reset: $(NETSIM_BUILD)/jpm_top_sim.v
	@echo "netsim: reset from unknown state, log in $(NETSIM_BUILD)/reset.log"
	$(SIM) $(NETSIM_FILES) dv/gate/tb_gate_reset.sv --top tb_gate_reset --seed $(NETSIM_SEED) \
	  > $(NETSIM_BUILD)/reset.log 2>&1; status=$$?; grep 'gate reset' $(NETSIM_BUILD)/reset.log; \
	  echo "netsim: reset exit $$status"; exit $$status
