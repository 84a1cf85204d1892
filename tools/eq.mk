# ============================================================================
# eq.mk : eqcheck of the synthesized and routed netlists
# ============================================================================

# Settings are in syn/eq.mk, the layouts in the Makefile
# $(1) top, $(2) netlist, $(3) stages folder, $(4) work folder, $(5) parameters,
# $(6) check name for EQ_GOLDEN_X_name and EQ_RESET_name
EQ_RUN = $(ROOT)/tools/eq.sh -t $(1) -f $(RTL_F) -n $(2) -s $(3) -w $(4) \
         $(foreach p,$(5),-G $(p)) -x $(or $(EQ_GOLDEN_X_$(6)),free) \
         $(if $(EQ_RESET_$(6)),-r $(EQ_RESET_$(6)) -R $(EQ_RESET_CYCLES)) \
         $(foreach l,$(SYN_LIBS) $(SYN_MACRO_LIBS),-l $(l)) \
         $(foreach c,$(EQ_CLOCKS),-c $(c)) -b $(EQ_WALL_S) -j $(EQ_THREADS)

EQ_PNR_TARGETS := $(addprefix eq-pnr-,$(PNR_LAYOUTS))

.PHONY: eq eq-pnr $(EQ_PNR_TARGETS)

# Netlist of make synth, default build
eq:
	@echo "eq: default build, synthesized netlist"
	@$(call EQ_RUN,$(TOP),$(SYN_BUILD)/default/$(TOP).v,$(SYN_BUILD)/default/stages,$(EQ_BUILD)/default,$(BUILD_default),default)

# Routed netlists of make pnr, one after the other
eq-pnr:
	@for layout in $(PNR_LAYOUTS); do \
	  $(MAKE) --no-print-directory eq-pnr-$$layout || exit 1; \
	done

$(EQ_PNR_TARGETS): eq-pnr-%:
	@echo "eq: layout $*, routed netlist"
	@$(call EQ_RUN,$(PNR_TOP_$*),$(call pnr_results,$*)/6_final.v,$(PNR_BUILD)/synth/$*/stages,$(EQ_BUILD)/pnr-$*,$(PNR_PARAMS_$*),pnr_$*)
