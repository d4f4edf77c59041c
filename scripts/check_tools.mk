# Fail early when a tool of the flow is missing

.PHONY: check-tools
check-tools:
	@for tool in $(firstword $(SIM)) $(firstword $(SYNTH)) $(VERILATOR) $(SLANG); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@echo "tools found"
