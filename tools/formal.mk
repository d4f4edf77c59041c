# Proof jobs under formal/

SBY            ?= sby
FORMAL_JOBS    ?= $(sort $(wildcard formal/*/*.sby))
FORMAL_BUILD   ?= $(BUILD)/formal
FORMAL_TIMEOUT ?= 900
YOSYS          ?= yosys

.PHONY: formal

# Run every task of every job one after the other, so a proof takes one solver thread.
# A job runs in its own folder, because its file list is relative to it.
# A job killed by the time limit fails, as does any task that ends short of a pass.
# The mutant rows held to be equivalent are then proved so, each against its unit.
formal:
	@mkdir -p $(FORMAL_BUILD); \
	failed=""; \
	start=$$(date +%s); \
	for job in $(FORMAL_JOBS); do \
	  name=$$(basename $$job .sby); \
	  echo "formal: $$job"; \
	  job_start=$$(date +%s); \
	  if (cd $$(dirname $$job) && timeout $(FORMAL_TIMEOUT) $(SBY) -f --sequential -j 1 \
	      --prefix $(abspath $(FORMAL_BUILD))/$$name $$(basename $$job)) > $(FORMAL_BUILD)/$$name.log 2>&1; then \
	    result=PASS; \
	  else \
	    result=FAIL; failed="$$failed $$name"; \
	  fi; \
	  grep -E "DONE|failed assertion|reached cover|unreached cover" $(FORMAL_BUILD)/$$name.log \
	    | sed 's/^SBY [0-9:]* /  /'; \
	  echo "formal: $$name $$result in $$(( $$(date +%s) - job_start )) s"; \
	done; \
	echo "formal: mutant equivalence"; \
	job_start=$$(date +%s); \
	if timeout $(FORMAL_TIMEOUT) python3 formal/mutant/equiv.py --yosys $(YOSYS) \
	    --build $(abspath $(FORMAL_BUILD))/equiv > $(FORMAL_BUILD)/equiv.log 2>&1; then \
	  result=PASS; \
	else \
	  result=FAIL; failed="$$failed equiv"; \
	fi; \
	grep -E "^equiv: " $(FORMAL_BUILD)/equiv.log | sed 's/^/  /'; \
	echo "formal: equiv $$result in $$(( $$(date +%s) - job_start )) s"; \
	echo "formal: all jobs in $$(( $$(date +%s) - start )) s"; \
	if [ -n "$$failed" ]; then echo "formal: FAILED:$$failed"; exit 1; fi; \
	echo "formal: every proof passed"
