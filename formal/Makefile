# ============================================================================
# Makefile : SymbiYosys proofs
# ============================================================================

ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BUILD := $(ROOT)/build/formal
NPROC ?= $(shell nproc)

.PHONY: all secded seq

all: secded seq

# A failed or undecided task makes sby exit non-zero
secded:
	@$(MAKE) -s -C $(ROOT)/formal/secded -j$(NPROC) BUILD=$(BUILD)/secded

seq:
	@mkdir -p $(BUILD)
	@cd $(ROOT)/formal/seq && sby -f -d $(BUILD)/seq sequencer.sby > $(BUILD)/seq.log 2>&1; \
	  status=$$?; printf '%-18s %s\n' sequencer "$$(tail -n 1 $(BUILD)/seq.log)"; exit $$status
