# ============================================================================
# tests.mk : unit and top-level regressions
# ============================================================================

UNITS := prim ingest transposer seq score coef record stats writer regs factor

UNIT_RUN_prim       := dv/unit/prim/run_prim.sh $(BUILD)/prim
UNIT_RUN_ingest     := dv/unit/ingest/run.sh $(BUILD)/ingest
UNIT_RUN_transposer := dv/unit/transposer/run.sh
UNIT_RUN_seq        := dv/unit/seq/run.sh
UNIT_RUN_score      := dv/unit/score/run.sh
UNIT_RUN_coef       := dv/unit/coef/run_coef.sh $(BUILD)/coef
UNIT_RUN_record     := dv/unit/record/run_record.sh $(BUILD)/record
UNIT_RUN_factor     := dv/unit/factor/run_factor.sh $(BUILD)/factor
UNIT_RUN_stats      := dv/unit/stats/run.sh
UNIT_RUN_writer     := INO_ROOT=$(ROOT) $(SIM_COCOTB) -b $(BUILD)/writer/sim \
                       -t tb_ino_event_writer -f dv/unit/writer/tb.f \
                       -m test_event_writer -p $(ROOT)/dv/unit/writer -G FIFO_WORDS=16
UNIT_RUN_regs       := INO_ROOT=$(ROOT) $(SIM_COCOTB) -b $(BUILD)/regs/sim \
                       -t tb_ino_regs -f dv/unit/regs/tb.f \
                       -m test_regs -p $(ROOT)/dv/unit/regs

.PHONY: test-units test-top test-top-default test-factor-small $(addprefix test-,$(UNITS))

# The two small triangles of the engine, for the mutants
test-factor-small:
	@mkdir -p $(BUILD)/log
	@cd $(ROOT) && FACTOR_BANDS="8 12" dv/unit/factor/run_factor.sh $(BUILD)/factor-small \
	  > $(BUILD)/log/unit-factor-small.log 2>&1; \
	  status=$$?; tail -n 1 $(BUILD)/log/unit-factor-small.log | sed 's/^/unit factor-small: /'; \
	  exit $$status

test-units: $(addprefix test-,$(UNITS))

$(addprefix test-,$(UNITS)): test-%:
	@mkdir -p $(BUILD)/log
	@cd $(ROOT) && $(UNIT_RUN_$*) > $(BUILD)/log/unit-$*.log 2>&1; \
	  status=$$?; tail -n 1 $(BUILD)/log/unit-$*.log | sed 's/^/unit $*: /'; \
	  exit $$status

test-top:
	@cd $(ROOT) && BUILD_DIR=$(BUILD)/top dv/tests/run_top.sh -j 6

test-top-default:
	@cd $(ROOT) && BUILD_DIR=$(BUILD)/top dv/tests/run_top.sh default

# ============================================================================
# Long runs outside the regression
# ============================================================================
.PHONY: test-long test-default-window

# Default datapath at BLOCK_LINES 2 and WINDOW_BLOCKS 2, on-board statistics
test-long:
	@cd $(ROOT) && BUILD_DIR=$(BUILD)/top dv/tests/run_top.sh defwin

# Default build through its first window fill and swap
test-default-window:
	@cd $(ROOT) && BUILD_DIR=$(BUILD)/top dv/tests/run_top.sh default_win
