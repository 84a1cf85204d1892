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
SBY_seg    := seg/seg.sby
SBY_sig    := sig/sig.sby
PARTS      := seq tmr edac fifo writer secded seg sig

tasks_of = $(shell sed -n '/^\[tasks\]/,/^$$/p' $(FORM)/$(SBY_$(1)) | sed '1d;/^$$/d')

# SECDED flips at every data width of the default build, by BDDs
SECDED_WIDTHS := 10 32 69 76 96 128 192
BDD    := $(foreach width,$(SECDED_WIDTHS),secded/w$(width)_single_bdd secded/w$(width)_double_bdd)
PROOFS := $(foreach part,$(PARTS),$(addprefix $(part)/,$(call tasks_of,$(part))))

# Proofs of over 15 minutes each, outside CI. CI keeps the FIFO's order
# and upset order proofs and the writer's progress proof.
LONG   := fifo/progress fifo/offer fifo/progress_upset fifo/offer_upset fifo/cover_upset \
          writer/progress_upset

# Every width the codec takes, outside CI
EVERY_WIDTH := $(filter-out $(BDD),$(foreach width,$(shell seq 4 256), \
                 secded/w$(width)_single_bdd secded/w$(width)_double_bdd))

.PHONY: all list long secded-every-width $(PROOFS) $(BDD) $(EVERY_WIDTH) secded/planted seg/planted sig/planted

# A failed or undecided task exits non-zero, and so fails the target.
# ABC hangs under a long TMPDIR, so the runs use /tmp.
all:
	@$(MAKE) -s -j$(NPROC) -f $(FORM)/Makefile $(PROOFS) $(BDD) secded/planted seg/planted sig/planted

secded-every-width:
	@$(MAKE) -s -j$(NPROC) -f $(FORM)/Makefile $(BDD) $(EVERY_WIDTH)

list:
	@printf '%s\n' $(filter-out $(LONG),$(PROOFS)) $(BDD) secded/planted seg/planted sig/planted

long:
	@$(MAKE) -s -j$(NPROC) -f $(FORM)/Makefile $(LONG)

$(PROOFS):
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

# Width and flip count come from the target name
$(BDD) $(EVERY_WIDTH):
	@mkdir -p $(BUILD)
	@name=$(notdir $@); width=$$(echo $$name | sed 's/^w\([0-9]*\)_.*/\1/'); \
	  case $$name in *_single_bdd) flips=1 ;; *) flips=2 ;; esac; \
	  start=$$(date +%s); \
	  TMPDIR=/tmp $(FORM)/secded/bdd_proof.sh $$width $$flips $(BUILD)/secded_$$name \
	    > $(BUILD)/secded_$$name.log 2>&1; \
	  status=$$?; \
	  printf '%-28s %5ss  %s\n' $@ $$(( $$(date +%s) - start )) "$$(tail -n 1 $(BUILD)/secded_$$name.log)"; \
	  exit $$status

# The planted faults must each give a counterexample
secded/planted:
	@mkdir -p $(BUILD)
	@start=$$(date +%s); \
	  TMPDIR=/tmp $(FORM)/secded/planted.sh $(BUILD)/secded_planted > $(BUILD)/secded_planted.log 2>&1; \
	  status=$$?; \
	  printf '%-28s %5ss  %s\n' $@ $$(( $$(date +%s) - start )) \
	    "$$(grep -c ': rejected$$' $(BUILD)/secded_planted.log) of 5 faults rejected"; \
	  exit $$status

seg/planted:
	@mkdir -p $(BUILD)
	@start=$$(date +%s); \
	  TMPDIR=/tmp $(FORM)/seg/planted.sh $(BUILD)/seg_planted > $(BUILD)/seg_planted.log 2>&1; \
	  status=$$?; \
	  printf '%-28s %5ss  %s\n' $@ $$(( $$(date +%s) - start )) \
	    "$$(grep -c ': rejected' $(BUILD)/seg_planted.log) of 8 faults rejected"; \
	  exit $$status

sig/planted:
	@mkdir -p $(BUILD)
	@start=$$(date +%s); \
	  TMPDIR=/tmp $(FORM)/sig/planted.sh $(BUILD)/sig_planted > $(BUILD)/sig_planted.log 2>&1; \
	  status=$$?; \
	  printf '%-28s %5ss  %s\n' $@ $$(( $$(date +%s) - start )) \
	    "$$(grep -c ': rejected' $(BUILD)/sig_planted.log) of 2 faults rejected"; \
	  exit $$status
