# Proof jobs under formal/

SBY             ?= sby
FORMAL_JOBS     ?= $(sort $(wildcard formal/*/*.sby))
FORMAL_BUILD    ?= $(BUILD)/formal
# Wall seconds a task, set for a run that shares two cores with the other CI targets
FORMAL_TIMEOUT  ?= 1800
FORMAL_PARALLEL ?= $(shell nproc)
YOSYS           ?= yosys

.PHONY: formal

# Run every task of every job and every mutant row held to be equivalent, each as its own
# process, as many at once as the machine has cores. A task past its time limit fails, as
# does any task that ends short of a pass.
formal: $(PYTHON_READY)
	$(PYTHON) formal/run.py --build $(FORMAL_BUILD) --parallel $(FORMAL_PARALLEL) \
	  --timeout $(FORMAL_TIMEOUT) --sby $(SBY) --yosys $(YOSYS) $(FORMAL_JOBS)
