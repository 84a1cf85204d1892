# ============================================================================
# Makefile : SECDED proofs, one SymbiYosys task per target
# ============================================================================

ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD ?= $(ROOT)/build/prim/formal
TASKS := $(shell sed -n '/^\[tasks\]/,/^$$/p' secded.sby | sed '1d;/^$$/d')

.PHONY: all clean $(TASKS)

all: $(TASKS)

$(TASKS):
	@mkdir -p $(BUILD)
	@sby -f -d $(BUILD)/$@ secded.sby $@ > $(BUILD)/$@.log 2>&1; \
	  status=$$?; \
	  printf '%-18s %s\n' $@ "$$(tail -n 1 $(BUILD)/$@.log)"; \
	  exit $$status

clean:
	rm -rf $(BUILD)
