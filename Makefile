# ============================================================================
# Makefile : lint, tests, elaboration check and mutants
# ============================================================================

ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD := $(ROOT)/build
NPROC ?= $(shell nproc)
RTL_F := $(ROOT)/rtl/ino_rxd.f
TB_F  := $(ROOT)/dv/tb/tb.f
TOP   := ino_rxd_top

include $(ROOT)/tools/tools.mk

# Recipes time their runs with the shell's time keyword
SHELL := /bin/bash
export TIMEFORMAT := %0R s wall, %0U s user, %0S s system

# ============================================================================
# Builds
# ============================================================================
BUILD_default := PIXELS=1024 IN_BANDS=256 DET_BANDS=64 LANES=4 BLOCK_LINES=8 WINDOW_BLOCKS=8 SEGMENTS=4
BUILD_small   := PIXELS=16 IN_BANDS=16 DET_BANDS=8 LANES=4 BLOCK_LINES=2 WINDOW_BLOCKS=2 SEGMENTS=2
BUILD_odd     := PIXELS=20 IN_BANDS=13 DET_BANDS=12 LANES=3 BLOCK_LINES=3 WINDOW_BLOCKS=3 SEGMENTS=3
BUILD_min     := PIXELS=16 IN_BANDS=8 DET_BANDS=8 LANES=1 BLOCK_LINES=2 WINDOW_BLOCKS=2 SEGMENTS=2
BUILD_max     := PIXELS=2048 IN_BANDS=256 DET_BANDS=64 LANES=8 BLOCK_LINES=16 WINDOW_BLOCKS=8 SEGMENTS=8
BUILDS        := default small odd min max

include $(ROOT)/syn/synth.mk
include $(ROOT)/syn/eq.mk

# ============================================================================
# Layout
# ============================================================================
# Reduced top level and the factorization engine alone, settings in pnr/.
# The top level build had the fewest cells of the small builds synthesized.
PNR_LAYOUTS       := top factor
PNR_TOP_top       := $(TOP)
PNR_PARAMS_top    := PIXELS=32 IN_BANDS=12 DET_BANDS=12 LANES=1 BLOCK_LINES=2 WINDOW_BLOCKS=2 SEGMENTS=2
PNR_UNITS_top     := $(SYN_UNITS)
PNR_TOP_factor    := ino_factor_engine
PNR_PARAMS_factor := DET_BANDS=64 WINDOW_BLOCKS=8
PNR_UNITS_factor  :=

include $(ROOT)/tools/pnr.mk

# Equivalence and gate-level runs, settings in syn/eq.mk
include $(ROOT)/tools/eq.mk
include $(ROOT)/tools/gl.mk

gflags = $(foreach p,$(BUILD_$(1)),-G $(p))
vflags = $(foreach p,$(BUILD_$(1)),-G$(p))

.PHONY: all ci lint lint-verilator lint-slang lint-units test test-model test-units \
        test-top elab mutants compile-check formal formal-ci formal-long synth coverage clean

all: ci

# CI runs every check, test, coverage run and mutant on one set of NPROC job
# slots. Each top-level test, coverage run, engine job and mutant is a target
# of its own, and make starts them in the order of CI_GOALS, each list
# longest first. The longest single jobs lead. A Verilator compile takes one
# slot, and the synthesis check and the gate-level run go beside the rest.
# A top-level test that a coverage run runs at the same parameters runs only
# under coverage (SKIP_COVERED, see dv/tests.mk).
CI_EARLY  = test-top-default $(addprefix mutant-,$(wordlist 1,3,$(MUTANT_LIST)))
CI_GOALS  = $(CI_EARLY) formal-ci coverage-ci test-top synth-check test-units gl \
             mutants-ci test-model elab lint

ci:
	@start=$$(date +%s); echo "=== ci: $(CI_GOALS)"; \
	  $(MAKE) --no-print-directory -k -j$(NPROC) VERILATOR_JOBS=1 SKIP_COVERED=1 \
	    $(CI_GOALS); status=$$?; \
	  echo "=== ci: took $$(( $$(date +%s) - start )) s"; \
	  [ $$status -eq 0 ] || { echo "ci: failed, see the errors above"; exit 1; }
	@echo "ci: every target passed"

# ============================================================================
# Lint
# ============================================================================
lint: lint-verilator lint-slang lint-units

lint-verilator: $(addprefix lint-verilator-,$(BUILDS))
lint-slang: $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	@echo "lint: Verilator, build $*"
	@verilator --lint-only -Wall --timing $(ROOT)/lint/waivers.vlt \
	  -F $(RTL_F) --top-module $(TOP) $(call vflags,$*)

lint-slang-%:
	@echo "lint: slang, build $*"
	@slang -q -F $(RTL_F) --top $(TOP) $(call gflags,$*)

# Units not yet in the top level, each over its own builds
LINT_UNIT_BUILDS := sig:TARGETS=1:DET_BANDS=8 sig:TARGETS=3:DET_BANDS=12 sig:TARGETS=8:DET_BANDS=64

lint-units:
	@for build in $(LINT_UNIT_BUILDS); do \
	  unit=$${build%%:*}; params=$$(echo $${build#*:} | tr ':' ' '); \
	  echo "lint: unit $$unit, $$params"; \
	  verilator --lint-only -Wall --timing $(ROOT)/lint/waivers.vlt $(ROOT)/lint/units.vlt \
	    -F $(ROOT)/dv/unit/$$unit/$$unit.f --top-module ino_$${unit}_table \
	    $$(for p in $$params; do printf -- '-G%s ' $$p; done) || exit 1; \
	  slang -q -F $(ROOT)/dv/unit/$$unit/$$unit.f --top ino_$${unit}_table \
	    $$(for p in $$params; do printf -- '-G %s ' $$p; done) || exit 1; \
	done

compile-check:
	@slang -q -F $(RTL_F) --top $(TOP) $(call gflags,small)

# ============================================================================
# Elaboration check
# ============================================================================
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@echo "elab: build $*"
	@$(call ELAB_CHECK,$(TOP),$(RTL_F),$(call gflags,$*))

# ============================================================================
# Tests
# ============================================================================
include $(ROOT)/dv/cov/coverage.mk
include $(ROOT)/dv/tests.mk

test: test-model test-units test-top test-top-default

test-model:
	cd $(ROOT)/dv/model && python3 -m pytest -q -p no:cacheprovider test_model.py test_factor_model.py

# ============================================================================
# Mutants
# ============================================================================
# One target per row, longest first, each keeping its verdict for the
# summary. Alone, the rows run on NPROC slots of their own.
MUTANT_UNITS ?=
MUTANT_RUN   := python3 $(ROOT)/mutants/run.py --units "$(MUTANT_UNITS)"
MUTANT_LIST  := $(shell $(MUTANT_RUN) --list)

.PHONY: mutants-ci mutant-rows

mutants:
	@$(MAKE) --no-print-directory -k -j$(NPROC) mutants-ci

mutant-rows: $(addprefix mutant-,$(MUTANT_LIST))

mutants-ci: mutant-rows
	@$(MUTANT_RUN) --summary

mutant-%:
	@$(MUTANT_RUN) --ids $* --record || true

# ============================================================================
# Formal
# ============================================================================
formal:
	$(MAKE) -C $(ROOT)/formal

formal-long:
	$(MAKE) -C $(ROOT)/formal long

# The proofs on the caller's job slots, the longest first
FORMAL_FIRST := writer/progress seg/planted fifo/order_upset seg/ring2 seg/ring3 fifo/order

formal-ci:
	+@list="$$(MAKEFLAGS= $(MAKE) -s --no-print-directory -C $(ROOT)/formal list)"; \
	  first=""; rest=""; \
	  for t in $(FORMAL_FIRST); do \
	    case " $$(echo $$list) " in *" $$t "*) first="$$first $$t" ;; esac; \
	  done; \
	  for t in $$list; do \
	    case " $$first " in *" $$t "*) ;; *) rest="$$rest $$t" ;; esac; \
	  done; \
	  $(MAKE) -s -C $(ROOT)/formal -f $(ROOT)/formal/Makefile $$first $$rest

clean:
	rm -rf $(BUILD)
