# ============================================================================
# tools.mk : tool commands for simulation, elaboration and synthesis
# ============================================================================

# Simulation: cocotb regressions on the Poppy simulator
SIM_COCOTB   := $(ROOT)/tools/run-cocotb.sh

# Elaboration check: no latch, loop, undriven or multiply driven net, and
# no warning of any code (a read past the end of an array is SV-276)
# $(1) top, $(2) file list, $(3) parameter words (-G NAME=VALUE)
# SRAM macros stay black boxes, declared by the project's macro models
ELAB_CHECK    = $(ROOT)/tools/elab-check.sh --top $(1) --rules chip --no-latches \
                --ours $(ROOT)/dv/unit/prim/fakeram7_models.sv \
                $(foreach m,$(SYN_MACROS),--blackbox $(m)) -F $(2) $(3)

# Synthesis of one build at the slow corner
# $(1) top, $(2) file list, $(3) parameters (NAME=VALUE), $(4) SDC, $(5) output folder
# The inner stages go to $(5)/stages for the equivalence check
SYNTH         = gatesyn $(ROOT)/tools/synth.tcl top=$(1) files=$(2) \
                'parameters=$(3)' sdc=$(4) out=$(5) threads=$(NPROC) \
                'libs=$(SYN_LIBS)' 'macro_libs=$(SYN_MACRO_LIBS)' \
                'lefs=$(SYN_LEFS)' 'dont_use=$(SYN_DONT_USE)' \
                'tie_high=$(SYN_TIE_HIGH)' 'tie_low=$(SYN_TIE_LOW)' \
                port_buffer=$(SYN_PORT_BUFFER) reset=$(SYN_RESET) \
                'units=$(SYN_UNITS)' stages=$(5)/stages
