# ============================================================================
# synth.mk : synthesis targets for the ASAP7 slow corner
# ============================================================================

# ============================================================================
# Platform
# ============================================================================
FLOW_HOME      ?= /opt/orfs/flow
ASAP7_DIR      ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR  := $(ASAP7_DIR)/lib/NLDM
ASAP7_VT       := RVT

# Slow corner (SS, 0.63 V, 100 C) standard cells
SYN_LIBS       := $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_$(ASAP7_VT)_SS_nldm_211120.lib.gz \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_$(ASAP7_VT)_SS_nldm_220122.lib.gz \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_$(ASAP7_VT)_SS_nldm_211120.lib.gz \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_$(ASAP7_VT)_SS_nldm_220123.lib \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_$(ASAP7_VT)_SS_nldm_211120.lib.gz

# SRAM macros of ino_ram_pkg
# The platform has one Liberty view of each macro (typical corner, ns units),
# so these come last and the SS cells keep ps as the unit.
SYN_MACROS     := fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 \
                  fakeram7_256x34 fakeram7_256x32 fakeram7_128x64 \
                  fakeram7_64x28 fakeram7_64x25 fakeram7_64x21
SYN_MACRO_LIBS := $(foreach m,$(SYN_MACROS),$(ASAP7_LIB_DIR)/$(m).lib)
SYN_LEFS       := $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
                  $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
                  $(foreach m,$(SYN_MACROS),$(ASAP7_DIR)/lef/$(m).lef)

# Same cell bans as the platform's DONT_USE_CELLS
SYN_DONT_USE    := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_TIE_HIGH    := TIEHIx1_ASAP7_75t_R H
SYN_TIE_LOW     := TIELOx1_ASAP7_75t_R L
SYN_PORT_BUFFER := BUFx2_ASAP7_75t_R
SYN_RESET       := i_rst_n

# Units timed apart, as NAME=PATTERN on the flat instance names
SYN_UNITS := score_lane=u_score.g_lane*.u_lane.* \
             score_engine=u_score.* \
             scatter_lane=u_scatter.g_lane*.u_lane.* \
             scatter_accum=u_scatter.* \
             ingest=u_ingest.* \
             transposer=u_transposer.* \
             ring=u_ring.* \
             coef_banks=u_coef.* \
             record=u_record.* \
             writer=u_writer.* \
             error_log=u_errlog.* \
             regs=u_regs.* \
             sequencer=u_sequencer.* \
             factor=u_factor.*

# ============================================================================
# Builds
# ============================================================================
SYN_SDC   := $(ROOT)/syn/ino_rxd.sdc
SYN_BUILD := $(BUILD)/syn

SYN_TARGETS := $(addprefix synth-,$(BUILDS))

.PHONY: synth $(SYN_TARGETS)

# Default build, and one target per build
synth: synth-default

$(SYN_TARGETS): synth-%:
	@echo "synth: build $*"
	@mkdir -p $(SYN_BUILD)/$*
	@$(call SYNTH,$(TOP),$(RTL_F),$(BUILD_$*),$(SYN_SDC),$(SYN_BUILD)/$*) \
	  > $(SYN_BUILD)/$*/synth.log 2>&1 \
	  || { tail -n 30 $(SYN_BUILD)/$*/synth.log; exit 1; }
	@cat $(SYN_BUILD)/$*/summary.txt

# ============================================================================
# Check
# ============================================================================
# The default build must meet timing with every TMR copy kept, in every unit
# alike, and leave complete reports. Reports of an earlier run are removed first, so that a
# run that stops early fails here.
SYN_CHECK_REPORTS := summary.txt units.rpt units_area.rpt tmr_units.rpt

.PHONY: synth-check

synth-check:
	@rm -f $(addprefix $(SYN_BUILD)/default/,$(SYN_CHECK_REPORTS))
	@$(MAKE) --no-print-directory synth-default
	@python3 $(ROOT)/syn/check_synth.py --units '$(SYN_UNITS)' $(SYN_BUILD)/default
