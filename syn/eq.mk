# ============================================================================
# eq.mk : equivalence check and gate-level run settings
# ============================================================================

# ============================================================================
# Equivalence
# ============================================================================
EQ_BUILD   := $(BUILD)/eq
EQ_CLOCKS  := i_clk
EQ_THREADS ?= 3
EQ_WALL_S  ?= 2400

# ============================================================================
# Gate-level run
# ============================================================================
# Small build as in the top-level suite, synthesized at the slow corner
GL_BUILD      := $(BUILD)/gl
GL_PARAMS     := PIXELS=16 IN_BANDS=12 DET_BANDS=8 LANES=2 BLOCK_LINES=2 WINDOW_BLOCKS=2
GL_FIFO_WORDS := 256
GL_LIST       := $(ROOT)/dv/gl/gl.f
GL_CELLS      := $(ASAP7_DIR)/verilog/stdcell

# Runs as NAME:MODULE:FILTER. The end-to-end test checks records and
# summaries against the model, the reset test starts from unknown state.
GL_RUNS := end_to_end:test_top:test_host_end_to_end$$ \
           reset_x:test_gl_reset:test_reset_from_unknown$$
