# ============================================================================
# gl.mk : gate-level cocotb runs on Poppy
# ============================================================================

# Settings are in syn/eq.mk
GL_INO_BUILD = $(subst $(space),$(comma),$(foreach p,$(GL_PARAMS),$(word 2,$(subst =, ,$(p))))),$(GL_FIFO_WORDS)
GL_RUN_NAMES := $(foreach r,$(GL_RUNS),$(word 1,$(subst :, ,$(r))))

comma := ,
empty :=
space := $(empty) $(empty)

.PHONY: gl gl-synth $(addprefix gl-,$(GL_RUN_NAMES))

gl: gl-synth
	@for run in $(GL_RUN_NAMES); do \
	  $(MAKE) --no-print-directory gl-$$run || exit 1; \
	done

gl-synth:
	@echo "gl: synthesis, $(GL_PARAMS)"
	@mkdir -p $(GL_BUILD)/synth
	@$(call SYNTH,$(TOP),$(RTL_F),$(GL_PARAMS),$(SYN_SDC),$(GL_BUILD)/synth) \
	  > $(GL_BUILD)/synth/synth.log 2>&1 \
	  || { tail -n 30 $(GL_BUILD)/synth/synth.log; exit 1; }
	@grep -E '^cells ' $(GL_BUILD)/synth/results.rpt

$(addprefix gl-,$(GL_RUN_NAMES)): gl-%:
	@$(ROOT)/tools/gl.sh -b $(GL_BUILD)/$* -n $(GL_BUILD)/synth/$(TOP).v -l $(GL_LIST) \
	  -c $(GL_CELLS) -B $(GL_INO_BUILD) \
	  -m $(word 2,$(subst :, ,$(filter $*:%,$(GL_RUNS)))) \
	  -e '$(word 3,$(subst :, ,$(filter $*:%,$(GL_RUNS))))' \
	  -p $(ROOT)/dv/gl:$(ROOT)/dv/tests:$(ROOT)/dv/model -k $(ROOT)/dv/tests/known_issues.txt
