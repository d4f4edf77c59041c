# Murphi protocol models

BUILD  ?= ../build/model
MODELS := $(wildcard *.m)
LIMIT  ?= 300

.PHONY: all
all: $(MODELS:%.m=$(BUILD)/%.ok)

$(BUILD)/%.c: %.m
	mkdir -p $(BUILD)
	rumur --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	cc -std=c11 -O2 -mcx16 -o $@ $< -lpthread

$(BUILD)/%.ok: $(BUILD)/%.bin
	@echo "model: checking $*"
	timeout $(LIMIT) $< | tee $(BUILD)/$*.log
	grep -q "No error found" $(BUILD)/$*.log
	touch $@
