# ============================================================================
# coverage.mk : line and branch coverage of the cocotb suites on Verilator
# ============================================================================
# make -f dv/cov/coverage.mk coverage, or include it from the Makefile

COV_ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
COV_DIR       := $(COV_ROOT)/dv/cov
COV_BUILD     := $(COV_ROOT)/build/cov
COV_RUNNER    := $(COV_DIR)/run-verilator.sh
COV_REPORT    := $(COV_DIR)/cov_report.py
COV_EXCLUDE   := $(COV_DIR)/exclusions.txt
COV_WAIVERS   := $(COV_DIR)/cover_waivers.txt
COV_COVER_SV  := $(COV_ROOT)/dv/tb/ino_rxd_cover.sv $(COV_ROOT)/dv/tb/ino_factor_cover.sv
COV_THRESHOLD ?= 90
COV_UNIT      := $(COV_ROOT)/dv/unit

# The rules time each run with the shell's time keyword
SHELL := /bin/bash
export TIMEFORMAT := %0R s wall, %0U s user, %0S s system

# Builds side by side, and compile jobs of one build
COV_JOBS ?= $(shell nproc)
export VERILATOR_JOBS ?= 2

# ============================================================================
# Runs
# ============================================================================
# One entry per build, each a word list of runner options. The entries
# follow the top-level and unit runners, keeping the small builds.

# Top level (run_top.sh), with the cover points bound into the DUT. Only
# these runs compile the bind file, so the simulator runs go without it.
TOP_KNOWN  = $(COV_ROOT)/dv/tests/known_issues.txt
TOP_FLIST  = $(COV_DIR)/tb_cover.f
TOP_OPTS   = -t ino_rxd_tb -f $(TOP_FLIST) -k $(TOP_KNOWN) \
             -p $(COV_ROOT)/dv/tests:$(COV_ROOT)/dv/model
TOP_PARAMS := PIXELS IN_BANDS DET_BANDS LANES BLOCK_LINES WINDOW_BLOCKS FIFO_WORDS SEGMENTS
comma      := ,
space      := $(subst ,, )
top_build   = $(TOP_OPTS) $(join $(addprefix -G,$(addsuffix =,$(TOP_PARAMS))),$(1))
top_env     = INO_BUILD=$(subst $(space),$(comma),$(strip $(1)))

# Builds run whole, PIXELS IN_BANDS DET_BANDS LANES BLOCK_LINES WINDOW_BLOCKS FIFO_WORDS
# SEGMENTS.
# The ring build has a single test.
BUILD_top_ring_f16 := 32  8  8 4 2 2  16  2
RUN_top_ring_f16   = $(call top_build,$(BUILD_top_ring_f16)) -m test_top -e 'test_full_output_ring'
TESTS_top_ring_f16 := test_top.test_full_output_ring
TOP_WHOLE_ALL      := top_ring_f16
$(foreach r,$(TOP_WHOLE_ALL),$(eval ENV_$(r) = $(call top_env,$(BUILD_$(r)))))

# Builds whose tests run one per process on one shared compile. A run is
# named BUILD.MODULE.TEST, and the test lists are read from the test files
# so that new tests join.
top_tests = $(shell sed -nE 's/^async def (test_[a-z0-9_]+).*/\1/p' $(COV_ROOT)/dv/tests/$(1).py)
top_runs  = $(addprefix $(1).$(2).,$(3))

BUILD_top_small   := 16 12  8 2  2 2 256  2
BUILD_top_factor  := 16 16  8 4  2 2 256  2
BUILD_top_odd     := 20 13 12 3  3 3 256  3
BUILD_top_lanes7  := 28 16  8 7  2 2 256  2
BUILD_top_lanes8  := 32 16  8 8  2 2 256  2
BUILD_top_lanes1  := 16  8  8 1  2 2 256  2
BUILD_top_corners := 64 16  8 4  2 2  16  2
BUILD_top_seg_bl4 := 32 16  8 4  4 2 256  4
# Segment tests of the seg_bl4 build
SEG_BL4_TESTS := test_segment_pivot_failure test_segment_low_count test_segment_ring_upsets \
                 test_segment_bank_upsets test_mode_changes test_upload_by_segment \
                 test_walker_global_mode test_diagnostic_window_regions \
                 test_segment_run_abort test_segment_restart_at_block_start \
                 test_mode_change_during_run

TOP_SPLIT_ALL := \
  $(call top_runs,top_seg_bl4,test_segments,$(SEG_BL4_TESTS)) \
  $(call top_runs,top_odd,test_top,test_host_end_to_end test_window_statistics \
    test_double_bit_transposer test_ram_inventory) \
  $(call top_runs,top_odd,test_segments,test_segmented_window_fill) \
  $(call top_runs,top_lanes8,test_top,test_host_end_to_end test_no_statistics \
    test_double_bit_w_bank test_ram_inventory) \
  $(call top_runs,top_lanes8,test_review,test_axi_random_backpressure) \
  $(call top_runs,top_lanes7,test_top,test_host_end_to_end test_window_statistics \
    test_ram_inventory) \
  $(call top_runs,top_factor,test_factor_top,$(call top_tests,test_factor_top)) \
  $(call top_runs,top_lanes1,test_top,test_host_end_to_end test_no_statistics \
    test_ram_inventory) \
  $(call top_runs,top_corners,test_corners,$(call top_tests,test_corners)) \
  $(call top_runs,top_small,test_top,$(filter-out test_full_output_ring,$(call top_tests,test_top))) \
  $(call top_runs,top_small,test_review,$(filter-out test_axi_random_backpressure,$(call top_tests,test_review)))
SPLIT_BUILDS := top_seg_bl4 top_odd top_lanes8 top_lanes7 top_factor top_corners top_lanes1 top_small

run_part = $(word $(2),$(subst ., ,$(1)))
$(foreach r,$(TOP_SPLIT_ALL),$(eval RUN_$(r) = $(call top_build,$(BUILD_$(call run_part,$(r),1))) \
  -m $(call run_part,$(r),2) -e '$(call run_part,$(r),2)\.$(call run_part,$(r),3)$$$$'))
$(foreach r,$(TOP_SPLIT_ALL),$(eval ENV_$(r) = $(call top_env,$(BUILD_$(call run_part,$(r),1))) \
  VERILATOR_OBJ=$(COV_BUILD)/$(call run_part,$(r),1)/obj))
$(foreach r,$(TOP_SPLIT_ALL),$(eval $(COV_BUILD)/$(r)/status: \
  $(COV_BUILD)/$(call run_part,$(r),1)/compiled))
$(foreach b,$(SPLIT_BUILDS),$(eval RUN_$(b)_compile = $(call top_build,$(BUILD_$(b))) -m test_top))

# ============================================================================
# Top-level runs kept in CI
# ============================================================================
# CI keeps the top-level runs below, longest first, which hit and hold every
# line, branch and cover point that all the runs above do, with the unit
# runs beside them (make coverage-top-spare). The spare runs, and any test
# that joins a test file, run on the simulator in CI (dv/tests.mk).
COV_TOP_RUNS := \
  $(call top_runs,top_seg_bl4,test_segments,test_segment_low_count test_mode_change_during_run \
    test_segment_run_abort test_segment_pivot_failure test_upload_by_segment) \
  top_ring_f16 \
  $(call top_runs,top_factor,test_factor_top,test_single_bit_work_ram test_ring_error_at_swap) \
  $(call top_runs,top_lanes7,test_top,test_host_end_to_end) \
  $(call top_runs,top_corners,test_corners,test_second_correction_lost test_double_bit_mu_bank \
    test_host_mode_clear_during_upload test_row_accumulator_upsets test_fifo_fill_under_stall \
    test_single_bit_fifo) \
  $(call top_runs,top_small,test_review,test_commit_at_first_beat test_table_busy_refusals) \
  $(call top_runs,top_small,test_top,test_double_bit_bandmap test_double_bit_w_bank \
    test_double_bit_mask test_double_bit_fifo test_double_bit_transposer test_axi_error_response \
    test_irq test_long_line)

COV_TOP_ALL        := $(TOP_SPLIT_ALL) $(TOP_WHOLE_ALL)
COV_TOP_SPARE_RUNS := $(filter-out $(COV_TOP_RUNS),$(COV_TOP_ALL))
SPLIT_RUNS         := $(filter $(COV_TOP_RUNS),$(TOP_SPLIT_ALL))
WHOLE_RUNS         := $(filter $(COV_TOP_RUNS),$(TOP_WHOLE_ALL))

# A renamed or removed test must not leave a kept run behind
ifneq ($(filter-out $(COV_TOP_ALL),$(COV_TOP_RUNS)),)
$(error COV_TOP_RUNS names no top-level run: $(filter-out $(COV_TOP_ALL),$(COV_TOP_RUNS)))
endif

# Primitives (run_prim.sh)
PRIM = $(COV_UNIT)/prim
SECDED_WIDTHS := 4 10 32 68 76 96 128 192 256
MUL_SHAPES    := 25_25_1 25_25_0 16_16_1 16_16_0 16_25_1

$(foreach w,$(SECDED_WIDTHS),$(eval RUN_prim_secded_$(w) = \
  -t tb_secded -f $(PRIM)/secded.f -m test_secded -p $(PRIM) -G DATA_W=$(w)))
$(foreach s,$(MUL_SHAPES),$(eval RUN_prim_mul_$(s) = \
  -t ino_mul -f $(PRIM)/mul.f -m test_mul -p $(PRIM) \
  $(addprefix -G ,A_W=$(word 1,$(subst _, ,$(s))) B_W=$(word 2,$(subst _, ,$(s))) \
  SIGNED=$(word 3,$(subst _, ,$(s))))))

EDAC = -t ino_edac_ram -f $(PRIM)/edac_ram.f -m test_edac_ram -p $(PRIM)
RUN_prim_edac_sweep        = $(EDAC) -G WORDS=64 -G DATA_W=32 -G WRITE_BACK=1 \
                             -G SWEEP=1 -G INST=5
RUN_prim_edac_no_writeback = $(EDAC) -G WORDS=64 -G DATA_W=32 -G WRITE_BACK=0 \
                             -G SWEEP=0 -G INST=2
RUN_prim_edac_split        = $(EDAC) -G WORDS=32 -G DATA_W=256 -G WRITE_BACK=1 \
                             -G SWEEP=1 -G SPLIT=2
RUN_prim_edac_ring_word    = $(EDAC) -G WORDS=40 -G DATA_W=192 -G WRITE_BACK=1 -G SWEEP=1
RUN_prim_edac_macros       = -t ino_edac_ram -f $(PRIM)/edac_ram_macros.f \
                             -m test_edac_ram -p $(PRIM) -D SYNTHESIS -G WORDS=536 \
                             -G DATA_W=192 -G SWEEP=0 -e clean_latency
RAM_SHAPES    := 536_201 256_84 4160_39 64_39
ram_shape      = -G WORDS=$(word 1,$(subst _, ,$(1))) -G WIDTH=$(word 2,$(subst _, ,$(1)))
$(foreach s,$(RAM_SHAPES),$(eval RUN_prim_ram_$(s) = -t ino_ram_sp -f $(PRIM)/ram_sp.f \
  -m test_ram_sp -p $(PRIM) $(call ram_shape,$(s))))
$(foreach s,$(RAM_SHAPES),$(eval RUN_prim_ram_$(s)_macros = -t ino_ram_sp \
  -f $(PRIM)/ram_sp_macros.f -m test_ram_sp -p $(PRIM) -D SYNTHESIS $(call ram_shape,$(s))))
RUN_prim_tmr_reg           = -t ino_tmr_reg -f $(PRIM)/tmr_reg.f -m test_tmr_reg -p $(PRIM) \
                             -G WIDTH=12 -G RESET_VALUE=2741
RUN_prim_error_log         = -t ino_error_log -f $(PRIM)/error_log.f -m test_error_log \
                             -p $(PRIM) -G N_SRC=12

COV_PRIM_ALL  := $(addprefix prim_secded_,$(SECDED_WIDTHS)) \
                 $(addprefix prim_mul_,$(MUL_SHAPES)) \
                 prim_edac_sweep prim_edac_no_writeback prim_edac_split \
                 prim_edac_ring_word prim_edac_macros $(addprefix prim_ram_,$(RAM_SHAPES)) \
                 $(addsuffix _macros,$(addprefix prim_ram_,$(RAM_SHAPES))) \
                 prim_tmr_reg prim_error_log
COV_PRIM_RUNS := prim_edac_ring_word prim_mul_25_25_1 prim_ram_256_84_macros \
                 prim_ram_4160_39_macros prim_ram_64_39_macros prim_error_log

# Coefficient bank (run_coef.sh)
$(foreach d,8 12 64,$(eval RUN_coef_d$(d) = -t ino_coef_bank \
  -f $(COV_UNIT)/coef/coef.f -m test_coef_bank -p $(COV_UNIT)/coef -G DET_BANDS=$(d)))
$(foreach s,3 8,$(eval RUN_coef_seg_d8_s$(s) = -t ino_coef_bank \
  -f $(COV_UNIT)/coef/coef.f -m test_coef_seg -p $(COV_UNIT)/coef -G DET_BANDS=8 -G SEGMENTS=$(s)))
COV_COEF_ALL  := coef_d8 coef_d12 coef_d64 coef_seg_d8_s3 coef_seg_d8_s8
COV_COEF_RUNS := coef_d12 coef_seg_d8_s3

# Factorization engine (run_factor.sh), the small triangles and D 36, with
# the engine's cover points. The default triangle (D 64) runs in
# coverage-long only, see below.
$(foreach d,8 12 36 64,$(eval RUN_factor_d$(d) = -t ino_factor_engine \
  -f $(COV_DIR)/factor.f -m test_factor_engine \
  -p $(COV_UNIT)/factor:$(COV_ROOT)/dv/model -G DET_BANDS=$(d)))
COV_FACTOR_RUNS := factor_d8 factor_d12 factor_d36

# Ingest (ingest/run.sh), PIXELS_IN_BANDS_DET_BANDS
INGEST_BUILDS := 16_24_8 20_40_12 36_16_8
$(foreach b,$(INGEST_BUILDS),$(eval RUN_ingest_$(b) = -t ino_ingest \
  -f $(COV_DIR)/ingest.f -m test_ingest -p $(COV_UNIT)/ingest \
  $(addprefix -G ,PIXELS=$(word 1,$(subst _, ,$(b))) IN_BANDS=$(word 2,$(subst _, ,$(b))) \
  DET_BANDS=$(word 3,$(subst _, ,$(b))))))
COV_INGEST_ALL  := $(addprefix ingest_,$(INGEST_BUILDS))
COV_INGEST_RUNS := ingest_16_24_8 ingest_36_16_8

# Record former (run_record.sh), PIXELS_DET_BANDS_LANES
RECORD_BUILDS := 16_8_4 20_12_3 16_8_1 24_8_8 36_16_5
RUN_record_fp32_conv = -t ino_fp32_conv -f $(COV_UNIT)/record/record.f \
                       -m test_fp32_conv -p $(COV_UNIT)/record
$(foreach b,$(RECORD_BUILDS),$(eval RUN_record_$(b) = -t ino_record_former \
  -f $(COV_UNIT)/record/record.f -m test_record_former -p $(COV_UNIT)/record \
  $(addprefix -G ,PIXELS=$(word 1,$(subst _, ,$(b))) DET_BANDS=$(word 2,$(subst _, ,$(b))) \
  LANES=$(word 3,$(subst _, ,$(b))))))
COV_RECORD_ALL  := record_fp32_conv $(addprefix record_,$(RECORD_BUILDS))
COV_RECORD_RUNS := record_16_8_4

# Score engine (score/run.sh), DET_BANDS_LANES_PIXELS
SCORE_BUILDS := 8_1_16 8_4_16 12_3_16 16_8_20
$(foreach b,$(SCORE_BUILDS),$(eval RUN_score_$(b) = -t ino_score_engine \
  -f $(COV_UNIT)/score/score.f -m test_score_engine -p $(COV_UNIT)/score \
  $(addprefix -G ,DET_BANDS=$(word 1,$(subst _, ,$(b))) LANES=$(word 2,$(subst _, ,$(b))) \
  PIXELS=$(word 3,$(subst _, ,$(b))))))
$(foreach b,$(SCORE_BUILDS),$(eval ENV_score_$(b) = \
  SCORE_DET_BANDS=$(word 1,$(subst _, ,$(b))) SCORE_LANES=$(word 2,$(subst _, ,$(b))) \
  SCORE_PIXELS=$(word 3,$(subst _, ,$(b)))))
COV_SCORE_ALL  := $(addprefix score_,$(SCORE_BUILDS))
COV_SCORE_RUNS := score_12_3_16

# Sequencer (seq/run.sh), PIXELS_DET_BANDS_LANES_BLOCK_LINES_SEGMENTS, with
# the test modules of each build as seq/run.sh chooses them
SEQ_BUILDS := 16_8_4_2_1 20_12_3_3_3 36_8_7_5_4 16_8_1_16_8 544_8_1_2_3
SEQ_MODULES             := test_sequencer,test_segments
SEQ_MODULES_16_8_1_16_8 := test_sequencer
SEQ_MODULES_544_8_1_2_3 := test_segments
$(foreach b,$(SEQ_BUILDS),$(eval RUN_seq_$(b) = -t ino_sequencer_tb \
  -f $(COV_DIR)/seq.f -m $(or $(SEQ_MODULES_$(b)),$(SEQ_MODULES)) -p $(COV_UNIT)/seq \
  $(addprefix -G ,PIXELS=$(word 1,$(subst _, ,$(b))) DET_BANDS=$(word 2,$(subst _, ,$(b))) \
  LANES=$(word 3,$(subst _, ,$(b))) BLOCK_LINES=$(word 4,$(subst _, ,$(b))) \
  SEGMENTS=$(word 5,$(subst _, ,$(b))))))
COV_SEQ_ALL  := $(addprefix seq_,$(SEQ_BUILDS))
COV_SEQ_RUNS := seq_544_8_1_2_3

# Scatter and ring (stats/run.sh), PIXELS_DET_BANDS_LANES_BLOCK_LINES_WINDOW_BLOCKS
STATS_BUILDS := 16_8_1_2_2 20_8_3_2_3 32_24_7_3_2 24_24_8_2_4
stats_word = $(word $(2),$(subst _, ,$(1)))
$(foreach b,$(STATS_BUILDS),$(eval RUN_stats_$(b) = -t tb_stats \
  -f $(COV_DIR)/stats.f -m test_stats -p $(COV_UNIT)/stats \
  $(addprefix -G ,PIXELS=$(call stats_word,$(b),1) DET_BANDS=$(call stats_word,$(b),2) \
  LANES=$(call stats_word,$(b),3) BLOCK_LINES=$(call stats_word,$(b),4) \
  WINDOW_BLOCKS=$(call stats_word,$(b),5))))
$(foreach b,$(STATS_BUILDS),$(eval ENV_stats_$(b) = \
  PIXELS=$(call stats_word,$(b),1) DET_BANDS=$(call stats_word,$(b),2) \
  LANES=$(call stats_word,$(b),3) BLOCK_LINES=$(call stats_word,$(b),4) \
  WINDOW_BLOCKS=$(call stats_word,$(b),5)))

# Ring by segment (stats/run.sh -u ring), the bench without its scatter,
# DET_BANDS_WINDOW_BLOCKS_SEGMENTS_SLOTS_BLOCK_LINES. SLOTS and BLOCK_LINES
# shape the bench's scatter traffic and reach it through the environment.
RING_BUILDS := 8_2_4_5_2 12_3_3_5_3 8_8_8_9_2 8_2_1_4_2 24_4_2_3_2
$(foreach b,$(RING_BUILDS),$(eval RUN_stats_ring_$(b) = -t tb_stats \
  -f $(COV_DIR)/ring.f -m test_ring -p $(COV_UNIT)/stats \
  $(addprefix -G ,SCATTER=0 DET_BANDS=$(call stats_word,$(b),1) \
  WINDOW_BLOCKS=$(call stats_word,$(b),2) SEGMENTS=$(call stats_word,$(b),3))))
$(foreach b,$(RING_BUILDS),$(eval ENV_stats_ring_$(b) = \
  DET_BANDS=$(call stats_word,$(b),1) WINDOW_BLOCKS=$(call stats_word,$(b),2) \
  SEGMENTS=$(call stats_word,$(b),3) SLOTS=$(call stats_word,$(b),4) \
  BLOCK_LINES=$(call stats_word,$(b),5)))

# Scatter accumulator by segment (stats/run.sh -u scatter), the bench
# without its ring, PIXELS_DET_BANDS_LANES_BLOCK_LINES_SEGMENTS
SCATTER_BUILDS := 16_8_1_2_1 20_8_3_3_3 20_8_2_2_3 28_8_2_8_4 36_12_4_3_4
$(foreach b,$(SCATTER_BUILDS),$(eval RUN_stats_scatter_$(b) = -t tb_stats \
  -f $(COV_DIR)/scatter.f -m test_scatter -p $(COV_UNIT)/stats \
  $(addprefix -G ,RING=0 PIXELS=$(call stats_word,$(b),1) DET_BANDS=$(call stats_word,$(b),2) \
  LANES=$(call stats_word,$(b),3) BLOCK_LINES=$(call stats_word,$(b),4) \
  SEGMENTS=$(call stats_word,$(b),5))))
$(foreach b,$(SCATTER_BUILDS),$(eval ENV_stats_scatter_$(b) = \
  PIXELS=$(call stats_word,$(b),1) DET_BANDS=$(call stats_word,$(b),2) \
  LANES=$(call stats_word,$(b),3) BLOCK_LINES=$(call stats_word,$(b),4) \
  SEGMENTS=$(call stats_word,$(b),5)))

COV_STATS_ALL  := $(addprefix stats_,$(STATS_BUILDS)) $(addprefix stats_ring_,$(RING_BUILDS)) \
                  $(addprefix stats_scatter_,$(SCATTER_BUILDS))
COV_STATS_RUNS := stats_20_8_3_2_3 stats_ring_8_2_4_5_2 stats_ring_8_2_1_4_2 \
                  stats_scatter_36_12_4_3_4

# Transposer (transposer/run.sh), PIXELS_DET_BANDS_LANES
TRANSPOSER_BUILDS := 16_8_1 20_12_1 20_8_2 36_12_3 16_8_4 20_12_5 36_8_7 20_8_8
$(foreach b,$(TRANSPOSER_BUILDS),$(eval RUN_transposer_$(b) = -t ino_transposer_tb \
  -f $(COV_DIR)/transposer.f -m test_transposer \
  -p $(COV_UNIT)/transposer:$(COV_UNIT)/seq \
  $(addprefix -G ,PIXELS=$(word 1,$(subst _, ,$(b))) DET_BANDS=$(word 2,$(subst _, ,$(b))) \
  LANES=$(word 3,$(subst _, ,$(b))))))
COV_TRANSPOSER_ALL  := $(addprefix transposer_,$(TRANSPOSER_BUILDS))
COV_TRANSPOSER_RUNS := transposer_16_8_1 transposer_20_8_8

# Register file and event writer, at their bench defaults
RUN_regs   = -t tb_ino_regs -f $(COV_UNIT)/regs/tb.f -m test_regs -p $(COV_UNIT)/regs
RUN_writer = -t tb_ino_event_writer -f $(COV_UNIT)/writer/tb.f -m test_event_writer \
             -p $(COV_UNIT)/writer

# Of the builds of each unit bench with an _ALL list, the _RUNS list keeps
# those whose points the others do not all hit and hold (make
# coverage-spare), so the figures are those that the _ALL lists give. The
# unit regressions still run every build on the simulator.
COV_UNIT_ALL   := $(COV_PRIM_ALL) $(COV_COEF_ALL) $(COV_INGEST_ALL) $(COV_RECORD_ALL) \
                  $(COV_SCORE_ALL) $(COV_SEQ_ALL) $(COV_STATS_ALL) $(COV_TRANSPOSER_ALL)
COV_SPARE_RUNS := $(filter-out $(COV_PRIM_RUNS) $(COV_COEF_RUNS) $(COV_INGEST_RUNS) \
                  $(COV_RECORD_RUNS) $(COV_SCORE_RUNS) $(COV_SEQ_RUNS) $(COV_STATS_RUNS) \
                  $(COV_TRANSPOSER_RUNS),$(COV_UNIT_ALL))

# Longest first: make starts the runs in this order
COV_UNIT_RUNS := $(COV_FACTOR_RUNS) $(COV_PRIM_RUNS) $(COV_COEF_RUNS) $(COV_INGEST_RUNS) \
                 $(COV_RECORD_RUNS) $(COV_SCORE_RUNS) $(COV_SEQ_RUNS) \
                 $(COV_STATS_RUNS) $(COV_TRANSPOSER_RUNS) regs writer
COV_RUNS      := $(COV_TOP_RUNS) $(COV_UNIT_RUNS)

# Too slow for CI under Verilator, measured by coverage-long
COV_LONG_RUNS := factor_d64

# ============================================================================
# Rules
# ============================================================================
.PHONY: coverage coverage-runs coverage-report coverage-ci coverage-long coverage-unique \
        coverage-spare coverage-top-spare coverage-clean cov-force

coverage:
	@$(MAKE) -f $(COV_DIR)/coverage.mk --no-print-directory -j$(COV_JOBS) coverage-runs
	@$(MAKE) -f $(COV_DIR)/coverage.mk --no-print-directory coverage-report

coverage-runs: $(foreach r,$(COV_RUNS),$(COV_BUILD)/$(r)/status)

# Builds run every time, because the RTL and the tests change beneath them.
# Verilator skips the compile of an unchanged build. A failed build records
# its status and leaves the report to fail, so every build still counts.
$(COV_BUILD)/%/status: cov-force
	@mkdir -p $(COV_BUILD)/$*
	@echo "coverage: $*"
	@cd $(COV_ROOT) && status=0; \
	  { time $(ENV_$*) $(COV_RUNNER) -b $(COV_BUILD)/$* $(RUN_$*) \
	    > $(COV_BUILD)/$*.log 2>&1 || status=$$?; } 2> $(COV_BUILD)/$*/time; \
	  echo $$status > $@; \
	  grep -E '^run-verilator: ([0-9]+ passed|FAIL|compile|no |simulator)' \
	    $(COV_BUILD)/$*.log | sed 's/^/  $*: /'; \
	  echo "  $*: $$(cat $(COV_BUILD)/$*/time)"

# Compile without running, for the runs that share the build
$(COV_BUILD)/%/compiled: cov-force
	@mkdir -p $(COV_BUILD)/$*
	@echo "coverage: compile $*"
	@cd $(COV_ROOT) && { time VERILATOR_COMPILE_ONLY=1 VERILATOR_OBJ=$(COV_BUILD)/$*/obj \
	  $(COV_RUNNER) -b $(COV_BUILD)/$* $(RUN_$*_compile) > $(COV_BUILD)/$*.log 2>&1 \
	  || echo "  $*: compile failed, see $*.log"; } 2> $(COV_BUILD)/$*/time; \
	  echo "  compile $*: $$(cat $(COV_BUILD)/$*/time)"
	@touch $@

COV_REPORT_OPTS = --root $(COV_ROOT) --build $(COV_BUILD) --exclusions $(COV_EXCLUDE) \
                  --threshold $(COV_THRESHOLD) $(addprefix --cover-source ,$(COV_COVER_SV)) \
                  --cover-module ino_rxd_cover --cover-module ino_factor_cover \
                  --cover-waivers $(COV_WAIVERS)

coverage-report:
	@python3 $(COV_REPORT) $(COV_REPORT_OPTS) $(COV_RUNS)

# The runs on the caller's job slots, for CI, then the report
coverage-ci: coverage-runs
	@python3 $(COV_REPORT) $(COV_REPORT_OPTS) $(COV_RUNS)

# The CI runs and the long ones, with one report over all of them
coverage-long:
	@$(MAKE) -f $(COV_DIR)/coverage.mk --no-print-directory -j$(COV_JOBS) \
	  $(foreach r,$(COV_LONG_RUNS) $(COV_RUNS),$(COV_BUILD)/$(r)/status)
	@python3 $(COV_REPORT) $(COV_REPORT_OPTS) $(COV_LONG_RUNS) $(COV_RUNS)

# Points that only one run hits, by run, after the runs, and the runs that
# can go together without moving a figure. COV_UNIQUE_RUNS narrows the list,
# COV_UNIQUE_KEEP names runs that stay whatever they hit, and
# COV_UNIQUE_CHOSEN names a choice whose points must equal those of the list.
COV_UNIQUE_OPTS = --root $(COV_ROOT) --build $(COV_BUILD) \
                  --cover-module ino_rxd_cover --cover-module ino_factor_cover \
                  $(addprefix --keep ,$(COV_UNIQUE_KEEP)) \
                  $(addprefix --chosen ,$(COV_UNIQUE_CHOSEN))

coverage-unique:
	@python3 $(COV_DIR)/cov_unique.py $(COV_UNIQUE_OPTS) $(or $(COV_UNIQUE_RUNS),$(COV_RUNS))

# The unit runs with the spare builds, to check the choice of the _RUNS lists
coverage-spare:
	@$(MAKE) -f $(COV_DIR)/coverage.mk --no-print-directory -j$(COV_JOBS) \
	  $(foreach r,$(COV_UNIT_RUNS) $(COV_SPARE_RUNS),$(COV_BUILD)/$(r)/status)
	@$(MAKE) -f $(COV_DIR)/coverage.mk --no-print-directory coverage-unique \
	  COV_UNIQUE_RUNS="$(COV_UNIT_RUNS) $(COV_SPARE_RUNS)"

# Every CI run with the spare top-level runs, to check the choice of
# COV_TOP_RUNS. Only top-level runs may go, and the check fails when the
# kept runs miss a point that the spare runs hit or hold.
coverage-top-spare:
	@$(MAKE) -f $(COV_DIR)/coverage.mk --no-print-directory -j$(COV_JOBS) \
	  $(foreach r,$(COV_RUNS) $(COV_TOP_SPARE_RUNS),$(COV_BUILD)/$(r)/status)
	@$(MAKE) -f $(COV_DIR)/coverage.mk --no-print-directory coverage-unique \
	  COV_UNIQUE_RUNS="$(COV_RUNS) $(COV_TOP_SPARE_RUNS)" COV_UNIQUE_KEEP="$(COV_UNIT_RUNS)" \
	  COV_UNIQUE_CHOSEN="$(COV_RUNS)"

coverage-clean:
	rm -rf $(COV_BUILD)

cov-force:
