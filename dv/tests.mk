# ============================================================================
# tests.mk : unit and top-level regressions
# ============================================================================

# JOB=NEEDS lists of the split suites
top_job  = $(firstword $(subst =, ,$(1)))
top_need = $(word 2,$(subst =, ,$(1)))

UNITS := prim ingest transposer seq score coef record stats writer regs sig

UNIT_RUN_prim       := dv/unit/prim/run_prim.sh $(BUILD)/prim
UNIT_RUN_ingest     := dv/unit/ingest/run.sh $(BUILD)/ingest
UNIT_RUN_transposer := dv/unit/transposer/run.sh
UNIT_RUN_seq        := dv/unit/seq/run.sh
UNIT_RUN_score      := dv/unit/score/run.sh
UNIT_RUN_coef       := dv/unit/coef/run_coef.sh $(BUILD)/coef
UNIT_RUN_record     := dv/unit/record/run_record.sh $(BUILD)/record
UNIT_RUN_stats      := dv/unit/stats/run.sh
UNIT_RUN_writer     := dv/unit/writer/run.sh $(BUILD)/writer
UNIT_RUN_regs       := dv/unit/regs/run.sh
UNIT_RUN_sig        := dv/unit/sig/run.sh $(BUILD)/sig

# ============================================================================
# Unit builds run under coverage
# ============================================================================
# With SKIP_COVERED=1, as in CI, the statistics benches leave to coverage the
# builds that a coverage run runs at the same parameters. The build tables of
# the runners are compared with the coverage lists word for word, so a build
# whose parameters differ runs here.
# Coverage run of each build of the stats runner, as NAME=RUN
stats_table := $(shell sed -n '/^builds="/,/^"/p' $(ROOT)/dv/unit/stats/run.sh | awk ' \
  NF > 2 { split("", v); for (i = 3; i <= NF; i++) { split($$i, kv, "="); v[kv[1]] = kv[2] } \
    if ($$1 == "stats") run = "stats_" v["PIXELS"] "_" v["DET_BANDS"] "_" v["LANES"] "_" \
      v["BLOCK_LINES"] "_" v["WINDOW_BLOCKS"]; \
    else if ($$1 == "ring") run = "stats_ring_" v["DET_BANDS"] "_" v["WINDOW_BLOCKS"] "_" \
      v["SEGMENTS"] "_" v["SLOTS"] "_" v["BLOCK_LINES"]; \
    else run = "stats_scatter_" v["PIXELS"] "_" v["DET_BANDS"] "_" v["LANES"] "_" \
      v["BLOCK_LINES"] "_" v["SEGMENTS"]; \
    print $$2 "=" run }')

ifeq ($(SKIP_COVERED),1)
STATS_LEFT  := $(foreach e,$(stats_table),$(if $(filter $(word 2,$(subst =, ,$(e))), \
                 $(COV_STATS_RUNS)),,$(word 1,$(subst =, ,$(e)))))
STATS_TAKEN := $(foreach e,$(stats_table),$(if $(filter $(word 2,$(subst =, ,$(e))), \
                 $(COV_STATS_RUNS)),$(word 1,$(subst =, ,$(e)))))
UNIT_RUN_stats = bash -c 'status=0; \
  $(if $(strip $(STATS_LEFT)),dv/unit/stats/run.sh $(STATS_LEFT) || status=1;) \
  echo "$$([ $$status -eq 0 ] && echo pass || echo FAIL), $(words $(STATS_TAKEN)) builds" \
    "run under coverage ($(strip $(STATS_TAKEN)))"; \
  exit $$status'
endif

.PHONY: test-units test-top test-top-default test-top-long test-factor test-factor-small \
        $(addprefix test-,$(UNITS))

# The two small triangles of the engine, for the mutants
test-factor-small:
	@mkdir -p $(BUILD)/log
	@cd $(ROOT) && FACTOR_BANDS="8 12" dv/unit/factor/run_factor.sh $(BUILD)/factor-small \
	  > $(BUILD)/log/unit-factor-small.log 2>&1; \
	  status=$$?; tail -n 1 $(BUILD)/log/unit-factor-small.log | sed 's/^/unit factor-small: /'; \
	  exit $$status

test-units: $(addprefix test-,$(UNITS)) test-factor

$(addprefix test-,$(UNITS)): test-%:
	@mkdir -p $(BUILD)/log
	@cd $(ROOT) && status=0; \
	  { time $(UNIT_RUN_$*) > $(BUILD)/log/unit-$*.log 2>&1 || status=$$?; } \
	    2> $(BUILD)/log/unit-$*.time; \
	  tail -n 1 $(BUILD)/log/unit-$*.log | sed 's/^/unit $*: /'; \
	  echo "unit $*: $$(tail -n 1 $(BUILD)/log/unit-$*.time)"; \
	  exit $$status

# ============================================================================
# Factorization engine jobs
# ============================================================================
# The default triangle is compiled once and each of its tests is a job of
# its own, so that it spreads over the job slots. The other triangles are a
# job each. The summary passes or fails the suite.
FACTOR_OUT  := $(BUILD)/factor
FACTOR_RUN  := cd $(ROOT) && dv/unit/factor/run_factor.sh
FACTOR_LIST := $(shell $(FACTOR_RUN) -l)
FACTOR_JOBS := $(foreach j,$(FACTOR_LIST),$(call top_job,$(j)))
$(foreach j,$(FACTOR_LIST),$(if $(call top_need,$(j)),\
  $(eval factor-job-$(call top_job,$(j)): factor-job-$(call top_need,$(j)))))

.PHONY: factor-jobs

factor-job-%:
	@$(FACTOR_RUN) -x $* $(FACTOR_OUT) || true

factor-jobs: $(addprefix factor-job-,$(FACTOR_JOBS))

test-factor: factor-jobs
	@mkdir -p $(BUILD)/log
	@$(FACTOR_RUN) -s $(FACTOR_OUT) > $(BUILD)/log/unit-factor.log 2>&1; \
	  status=$$?; cat $(BUILD)/log/unit-factor.log | sed 's/^/unit factor: /'; \
	  exit $$status

# ============================================================================
# Top level, one target a job
# ============================================================================
# run_top.sh lists the jobs of its builds longest first, each with the
# compile it needs, and make runs them on its own job slots beside every
# other target. A job records its status and never stops make, and the
# summary of run_top.sh passes or fails the suite. Run with -jN.
TOP_OUT := $(BUILD)/top

# ============================================================================
# Top-level tests run under coverage
# ============================================================================
# With SKIP_COVERED=1, as in CI, a test that a coverage run runs at the
# same parameters is not run again on the simulator, and the summary counts
# the coverage run's status. Each pair names a build of run_top.sh and the
# coverage build that stands for it. The check (run_top.sh -c) fails when the
# parameters of a pair differ, a pair stands for no test, or a spare coverage
# run (COV_TOP_SPARE_RUNS) has no simulator build in CI or more than one.
SKIP_COVERED      ?= 0
TOP_COVERED_PAIRS := small_up=top_small small_l2=top_small review=top_small \
                     lanes7=top_lanes7 factor_a=top_factor factor_b=top_factor \
                     corners=top_corners ring_f16=top_ring_f16 seg_bl4=top_seg_bl4
TOP_COVERED_FILE  := $(TOP_OUT)/covered.txt
TOP_SPARE_FILE    := $(TOP_OUT)/spare.txt

pair_sim = $(firstword $(subst =, ,$(1)))
pair_cov = $(word 2,$(subst =, ,$(1)))

# One line per test: BUILD, parameters, MODULE.TEST, coverage run folder
covered_split = $(foreach r,$(SPLIT_RUNS),$(if $(filter $(call pair_cov,$(1)),\
  $(call run_part,$(r),1)),"$(call pair_sim,$(1)) $(strip $(BUILD_$(call pair_cov,$(1)))) \
  $(call run_part,$(r),2).$(call run_part,$(r),3) $(COV_BUILD)/$(r)"))
covered_whole = $(foreach r,$(filter $(call pair_cov,$(1)),$(WHOLE_RUNS)),\
  $(foreach t,$(TESTS_$(r)),"$(call pair_sim,$(1)) $(strip $(BUILD_$(r))) $(t) $(COV_BUILD)/$(r)"))
covered_lines = $(foreach p,$(TOP_COVERED_PAIRS),$(call covered_split,$(p)) $(call covered_whole,$(p)))

# One line per spare run: parameters, MODULE.TEST and the run's name
spare_build = $(BUILD_$(if $(BUILD_$(1)),$(1),$(call run_part,$(1),1)))
spare_tests = $(or $(TESTS_$(1)),$(call run_part,$(1),2).$(call run_part,$(1),3))
spare_lines = $(foreach r,$(COV_TOP_SPARE_RUNS),\
  $(foreach t,$(call spare_tests,$(r)),"$(strip $(call spare_build,$(r))) $(t) $(r)"))

# Coverage runs of the pairs, whose status the summary reads
covered_runs  = $(foreach p,$(TOP_COVERED_PAIRS),$(foreach r,$(SPLIT_RUNS),$(if \
  $(filter $(call pair_cov,$(p)),$(call run_part,$(r),1)),$(r))) \
  $(filter $(call pair_cov,$(p)),$(WHOLE_RUNS)))

.PHONY: top-covered

top-covered:
	@mkdir -p $(TOP_OUT)
	@printf '%s\n' $(covered_lines) | tr -s ' ' > $(TOP_COVERED_FILE)
	@printf '%s\n' $(spare_lines) | tr -s ' ' | sed '/^$$/d' > $(TOP_SPARE_FILE)
	@cd $(ROOT) && TOP_COVERED=$(TOP_COVERED_FILE) TOP_SPARE=$(TOP_SPARE_FILE) \
	  dv/tests/run_top.sh -c

# The default build has no coverage run, so its jobs wait for no covered
# list. Behind that list make was seen to start the longest job of CI last.
TOP_RUN_PLAIN := cd $(ROOT) && BUILD_DIR=$(TOP_OUT) dv/tests/run_top.sh

ifeq ($(SKIP_COVERED),1)
TOP_RUN := cd $(ROOT) && BUILD_DIR=$(TOP_OUT) TOP_COVERED=$(TOP_COVERED_FILE) dv/tests/run_top.sh
TOP_COVERED_DEPS  = $(addsuffix /status,$(addprefix $(COV_BUILD)/,$(sort $(covered_runs))))
else
TOP_RUN := $(TOP_RUN_PLAIN)
TOP_COVERED_DEPS  =
endif

TOP_LIST         := $(shell $(TOP_RUN) -l)
TOP_DEFAULT_LIST := $(shell $(TOP_RUN) -l default)
TOP_JOBS         := $(foreach j,$(TOP_LIST),$(call top_job,$(j)))
TOP_DEFAULT_JOBS := $(foreach j,$(TOP_DEFAULT_LIST),$(call top_job,$(j)))
$(foreach j,$(TOP_LIST) $(TOP_DEFAULT_LIST),$(if $(call top_need,$(j)),\
  $(eval top-job-$(call top_job,$(j)): top-job-$(call top_need,$(j)))))

.PHONY: top-jobs top-default-jobs

top-job-%: | $(if $(filter 1,$(SKIP_COVERED)),top-covered)
	@$(TOP_RUN) -x $* || true

$(addprefix top-job-,$(TOP_DEFAULT_JOBS)): top-job-%:
	@$(TOP_RUN_PLAIN) -x $* || true

top-jobs: $(addprefix top-job-,$(TOP_JOBS))
top-default-jobs: $(addprefix top-job-,$(TOP_DEFAULT_JOBS))

test-top: top-jobs $(TOP_COVERED_DEPS)
	@$(TOP_RUN) -s

test-top-default: top-default-jobs
	@$(TOP_RUN_PLAIN) -s default

# Long single runs, outside CI, on run_top.sh's own NPROC slots
test-top-long:
	@long="$$($(TOP_RUN) -n)"; \
	  if [ -z "$$long" ]; then echo "test-top-long: the runs list holds no long build"; \
	  else $(TOP_RUN) -j $(NPROC) $$long; fi

# Builds kept out of CI for their length, on the simulator
test-top-extra:
	@$(TOP_RUN) -j $(NPROC) $$($(TOP_RUN) -o)

# ============================================================================
# Long runs outside the regression
# ============================================================================
# run_top.sh runs the long builds on Verilator. The -sim targets run the same
# tests on the simulator, in a folder of their own.
TOP_RUN_SIM := cd $(ROOT) && BUILD_DIR=$(BUILD)/top-sim TOP_VERILATOR_BUILDS= dv/tests/run_top.sh

.PHONY: test-top-extra test-long test-long-sim test-default-window test-default-window-sim \
        test-segment-window

# Default datapath at BLOCK_LINES 2 and WINDOW_BLOCKS 2, on-board statistics
test-long:
	@$(TOP_RUN) defwin_long

test-long-sim:
	@$(TOP_RUN_SIM) defwin_long

# Default build through its first window fill and swap
test-default-window:
	@$(TOP_RUN) fullwin_long

test-default-window-sim:
	@$(TOP_RUN_SIM) fullwin_long

# Default datapath, segmented, BLOCK_LINES 4 and WINDOW_BLOCKS 2, through
# the runs of all four segments and their swaps
test-segment-window:
	@$(TOP_RUN) segwin_long

