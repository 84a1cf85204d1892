# ============================================================================
# gl.mk : gate-level cocotb runs on Poppy
# ============================================================================

# Settings are in syn/eq.mk
# INO_BUILD order: the six size parameters, FIFO_WORDS, SEGMENTS
GL_INO_BUILD = $(subst $(space),$(comma),$(foreach p,$(filter-out SEGMENTS=%,$(GL_PARAMS)),$(word 2,$(subst =, ,$(p))))),$(GL_FIFO_WORDS),$(patsubst SEGMENTS=%,%,$(filter SEGMENTS=%,$(GL_PARAMS)))
GL_ALL_RUNS  := $(GL_RUNS) $(GL_RUNS_LONG)
GL_RUN_NAMES := $(foreach r,$(GL_RUNS),$(word 1,$(subst :, ,$(r))))
GL_LONG_NAMES := $(foreach r,$(GL_RUNS_LONG),$(word 1,$(subst :, ,$(r))))

# Cell models: functions of the synthesis libraries, or the kit's models
GL_CELL_FILE := $(GL_BUILD)/synth/cells.v
GL_MODEL_ARGS = $(if $(filter $(1),$(GL_KIT_RUNS)),-c $(GL_CELLS),$(if $(filter liberty,$(GL_MODELS)),-M $(GL_CELL_FILE),-c $(GL_CELLS)))

comma := ,
empty :=
space := $(empty) $(empty)

.PHONY: gl gl-long gl-synth $(addprefix gl-,$(GL_RUN_NAMES) $(GL_LONG_NAMES))

gl: gl-synth
	@for run in $(GL_RUN_NAMES); do \
	  $(MAKE) --no-print-directory gl-$$run || exit 1; \
	done

gl-long: gl-synth
	@for run in $(GL_LONG_NAMES); do \
	  $(MAKE) --no-print-directory gl-$$run || exit 1; \
	done

gl-synth:
	@case "$(GL_MODELS)" in liberty|kit) ;; \
	  *) echo "gl: GL_MODELS must be liberty or kit, not '$(GL_MODELS)'"; exit 2 ;; esac
	@echo "gl: synthesis, $(GL_PARAMS)"
	@mkdir -p $(GL_BUILD)/synth
	@$(call SYNTH,$(TOP),$(RTL_F),$(GL_PARAMS),$(SYN_SDC),$(GL_BUILD)/synth) \
	  > $(GL_BUILD)/synth/synth.log 2>&1 \
	  || { tail -n 30 $(GL_BUILD)/synth/synth.log; exit 1; }
	@grep -E '^cells ' $(GL_BUILD)/synth/results.rpt
	@python3 $(ROOT)/tools/gl_cells.py --netlist $(GL_BUILD)/synth/$(TOP).v \
	  --ignore 'fakeram7_.*' --out $(GL_CELL_FILE) $(SYN_LIBS)

$(addprefix gl-,$(GL_RUN_NAMES) $(GL_LONG_NAMES)): gl-%:
	@$(ROOT)/tools/gl.sh -b $(GL_BUILD)/$* -n $(GL_BUILD)/synth/$(TOP).v -l $(GL_LIST) \
	  $(call GL_MODEL_ARGS,$*) -B $(GL_INO_BUILD) \
	  -m $(word 2,$(subst :, ,$(filter $*:%,$(GL_ALL_RUNS)))) \
	  -e '$(word 3,$(subst :, ,$(filter $*:%,$(GL_ALL_RUNS))))' \
	  -p $(ROOT)/dv/gl:$(ROOT)/dv/tests:$(ROOT)/dv/model -k $(ROOT)/dv/tests/known_issues.txt
