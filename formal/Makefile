# ============================================================================
# Makefile : SymbiYosys proofs, one task per target
# ============================================================================

ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
FORM  := $(ROOT)/formal
BUILD := $(ROOT)/build/formal
NPROC ?= $(shell nproc)

# Proof files and their tasks
SBY_secded := secded/secded.sby
SBY_tmr    := tmr/tmr.sby
SBY_edac   := edac/edac.sby
SBY_fifo   := fifo/fifo.sby
SBY_seq    := seq/sequencer.sby
SBY_writer := writer/writer.sby
PARTS      := seq tmr edac fifo writer secded

tasks_of = $(shell sed -n '/^\[tasks\]/,/^$$/p' $(FORM)/$(SBY_$(1)) | sed '1d;/^$$/d')

# Free-data double flips at 96, 128 and 192 bits take far longer than the rest
LONG   := $(addprefix secded/,$(filter-out %_zero,$(filter w96_double_% w128_double_% \
            w192_double_%,$(call tasks_of,secded))))
PROOFS := $(filter-out $(LONG),$(foreach part,$(PARTS),$(addprefix $(part)/,$(call tasks_of,$(part)))))

.PHONY: all secded-long list $(PROOFS) $(LONG)

# A failed or undecided task makes sby exit non-zero, and so the target.
# ABC hangs under a long TMPDIR, so the runs use /tmp.
all:
	@$(MAKE) -s -j$(NPROC) -f $(FORM)/Makefile $(PROOFS)

secded-long:
	@$(MAKE) -s -j$(NPROC) -f $(FORM)/Makefile $(LONG)

list:
	@printf '%s\n' $(PROOFS)

$(PROOFS) $(LONG):
	@mkdir -p $(BUILD)
	@part=$(word 1,$(subst /, ,$@)); task=$(word 2,$(subst /, ,$@)); \
	  start=$$(date +%s); \
	  cd $(FORM)/$(dir $(SBY_$(word 1,$(subst /, ,$@)))) && \
	  TMPDIR=/tmp sby -f -d $(BUILD)/$${part}_$$task $(notdir $(SBY_$(word 1,$(subst /, ,$@)))) $$task \
	    > $(BUILD)/$${part}_$$task.log 2>&1; \
	  status=$$?; \
	  printf '%-28s %5ss  %s\n' $@ $$(( $$(date +%s) - start )) \
	    "$$(tail -n 1 $(BUILD)/$${part}_$$task.log | sed 's/^SBY [0-9:]* //')"; \
	  exit $$status
