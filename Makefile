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

.PHONY: all ci lint lint-verilator lint-slang test test-model test-units \
        test-top elab mutants compile-check formal synth coverage clean

all: ci

# Phase 1 runs every check, test and coverage run on one set of NPROC job
# slots, longest first: each top-level test and coverage run is a target of
# its own, and a Verilator compile takes one slot. The synthesis check of the
# default build and the gate-level run of the small build go beside them.
# Phase 2 runs the mutants, which take every core themselves.
CI_PHASE1 := test-top-default coverage-ci test-top synth-check gl test-units test-model formal elab lint
CI_PHASE2 := mutants

ci:
	@start=$$(date +%s); echo "=== ci: $(CI_PHASE1)"; \
	  $(MAKE) --no-print-directory -k -j$(NPROC) VERILATOR_JOBS=1 $(CI_PHASE1); status=$$?; \
	  echo "=== ci: phase 1 took $$(( $$(date +%s) - start )) s"; \
	  [ $$status -eq 0 ] || { echo "ci: $(CI_PHASE1) failed"; exit 1; }
	@start=$$(date +%s); echo "=== ci: $(CI_PHASE2)"; \
	  $(MAKE) --no-print-directory $(CI_PHASE2); status=$$?; \
	  echo "=== ci: phase 2 took $$(( $$(date +%s) - start )) s"; \
	  [ $$status -eq 0 ] || { echo "ci: $(CI_PHASE2) failed"; exit 1; }
	@echo "ci: $(words $(CI_PHASE1) $(CI_PHASE2)) passed, 0 failed"

# ============================================================================
# Lint
# ============================================================================
lint: lint-verilator lint-slang

lint-verilator: $(addprefix lint-verilator-,$(BUILDS))
lint-slang: $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	@echo "lint: Verilator, build $*"
	@verilator --lint-only -Wall --timing $(ROOT)/lint/waivers.vlt \
	  -F $(RTL_F) --top-module $(TOP) $(call vflags,$*)

lint-slang-%:
	@echo "lint: slang, build $*"
	@slang -q -F $(RTL_F) --top $(TOP) $(call gflags,$*)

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
include $(ROOT)/dv/tests.mk
include $(ROOT)/dv/cov/coverage.mk

test: test-model test-units test-top test-top-default

test-model:
	cd $(ROOT)/dv/model && python3 -m pytest -q -p no:cacheprovider test_model.py test_factor_model.py

# ============================================================================
# Mutants
# ============================================================================
MUTANT_UNITS ?=

mutants:
	python3 $(ROOT)/mutants/run.py --units "$(MUTANT_UNITS)" --jobs $(NPROC)

# ============================================================================
# Formal
# ============================================================================
formal:
	$(MAKE) -C $(ROOT)/formal

clean:
	rm -rf $(BUILD)
