# ============================================================================
# pnr.mk : gatesyn and laypnr runs of the layouts
# ============================================================================

# The layouts come from the Makefile: PNR_LAYOUTS, and for each layout L
# its top module PNR_TOP_L, parameters PNR_PARAMS_L and timed units
# PNR_UNITS_L. Settings and constraints are in pnr/.
PNR_CONFIG  := $(ROOT)/pnr/config.mk
PNR_SDC     := $(ROOT)/pnr/ino_pnr.sdc
PNR_REPORT  := $(ROOT)/pnr/pnr_report.py
PNR_BUILD   := $(BUILD)/pnr
PNR_THREADS ?= 3
PNR_ROUTER  := /usr/local/bin/laypnr

# Flow folders of layout $(1)
pnr_results = $(PNR_BUILD)/results/asap7/$(1)/base

# gatesyn at the slow corner, with the layout SDC
# $(1) layout
PNR_SYNTH   = gatesyn $(ROOT)/tools/synth.tcl top=$(PNR_TOP_$(1)) files=$(RTL_F) \
              'parameters=$(PNR_PARAMS_$(1))' sdc=$(PNR_SDC) \
              out=$(PNR_BUILD)/synth/$(1) threads=$(PNR_THREADS) \
              'libs=$(SYN_LIBS)' 'macro_libs=$(SYN_MACRO_LIBS)' \
              'lefs=$(SYN_LEFS)' 'dont_use=$(SYN_DONT_USE)' \
              'tie_high=$(SYN_TIE_HIGH)' 'tie_low=$(SYN_TIE_LOW)' \
              port_buffer=$(SYN_PORT_BUFFER) reset=$(SYN_RESET) \
              'units=$(PNR_UNITS_$(1))' stages=$(PNR_BUILD)/synth/$(1)/stages

# The stock flow with laypnr, from the synthesized netlist. The -o options
# keep make from redoing synthesis over the copied netlist and SDC.
# $(1) layout
PNR_FLOW    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(PNR_CONFIG) PNR_DESIGN=$(1) \
              PNR_NETLIST=$(PNR_BUILD)/synth/$(1)/$(PNR_TOP_$(1)).v \
              WORK_HOME=$(PNR_BUILD) FLOW_HOME=$(FLOW_HOME) \
              OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_THREADS) \
              -o $(call pnr_results,$(1))/1_2_yosys.v \
              -o $(call pnr_results,$(1))/1_2_yosys.sdc \
              finish

PNR_TARGETS := $(addprefix pnr-,$(PNR_LAYOUTS))

.PHONY: pnr pnr-report $(PNR_TARGETS)

# One layout at a time, each on PNR_THREADS cores
pnr:
	@for layout in $(PNR_LAYOUTS); do \
	  $(MAKE) --no-print-directory pnr-$$layout || exit 1; \
	done
	@python3 $(PNR_REPORT) --build $(PNR_BUILD) $(PNR_LAYOUTS)

$(PNR_TARGETS): pnr-%:
	@echo "pnr: $* synthesis"
	@rm -rf $(PNR_BUILD)/synth/$* $(foreach d,results logs reports objects,$(PNR_BUILD)/$(d)/asap7/$*)
	@mkdir -p $(PNR_BUILD)/synth/$* $(call pnr_results,$*)
	@$(call PNR_SYNTH,$*) > $(PNR_BUILD)/synth/$*/synth.log 2>&1 \
	  || { tail -n 30 $(PNR_BUILD)/synth/$*/synth.log; exit 1; }
	@cat $(PNR_BUILD)/synth/$*/summary.txt
	@cp $(PNR_BUILD)/synth/$*/$(PNR_TOP_$*).v $(call pnr_results,$*)/1_2_yosys.v
	@cp $(PNR_SDC) $(call pnr_results,$*)/1_2_yosys.sdc
	@echo "pnr: $* layout"
	@$(call PNR_FLOW,$*) > $(PNR_BUILD)/flow_$*.log 2>&1 \
	  || { tail -n 40 $(PNR_BUILD)/flow_$*.log; exit 1; }
	@python3 $(PNR_REPORT) --build $(PNR_BUILD) $*

pnr-report:
	@python3 $(PNR_REPORT) --build $(PNR_BUILD) $(PNR_LAYOUTS)
