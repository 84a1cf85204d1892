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

# Open bits of the RTL and the reset of each check. Every check runs in the
# strict form, from any power-up of the netlist and with an x of the RTL
# left free, so that the netlist may rely on no value of it. A reset or
# dont_care set here would weaken the check named.
EQ_RESET_CYCLES        := 2
EQ_GOLDEN_X_default    := free
EQ_RESET_default       :=
EQ_GOLDEN_X_pnr_top    := free
EQ_RESET_pnr_top       :=
EQ_GOLDEN_X_pnr_factor := free
EQ_RESET_pnr_factor    :=

# ============================================================================
# Gate-level run
# ============================================================================
# Small build as in the top-level suite, synthesized at the slow corner
GL_BUILD      := $(BUILD)/gl
GL_PARAMS     := PIXELS=16 IN_BANDS=12 DET_BANDS=8 LANES=2 BLOCK_LINES=2 WINDOW_BLOCKS=2 SEGMENTS=2
GL_FIFO_WORDS := 256
GL_LIST       := $(ROOT)/dv/gl/gl.f
GL_CELLS      := $(ASAP7_DIR)/verilog/stdcell

# Cell models: liberty (functions of SYN_LIBS) or kit (GL_CELLS). The
# start from unknown state always takes the kit's models, whose flops and
# gates treat x as the kit defines it.
GL_MODELS   ?= liberty
GL_KIT_RUNS := reset_x

# Runs as NAME:MODULE:FILTER. make gl runs GL_RUNS, make gl-long
# GL_RUNS_LONG. The reset test starts from unknown state, the others check
# records and summaries against the model.
GL_RUNS      := reset_x:test_gl_reset:test_reset_from_unknown$$ \
                long_line:test_top:test_long_line$$
GL_RUNS_LONG := end_to_end:test_top:test_host_end_to_end$$
