# ============================================================================
# ino_pnr.sdc : layout constraints of ino_rxd_top and ino_factor_engine
# ============================================================================

# Times in ps, capacitances in fF (ASAP7 Liberty units)

# ============================================================================
# Clock
# ============================================================================
set clock_period      1875
set clock_uncertainty 60
set clock_hold_margin 20

create_clock -name i_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty -setup $clock_uncertainty [get_clocks i_clk]
set_clock_uncertainty -hold  $clock_hold_margin [get_clocks i_clk]

# ============================================================================
# Port budgets
# ============================================================================
# Every port is registered on the far side, in the same clock, so each side
# gets a fifth of the period for wires and its own logic. The reset is a
# synchronous input and is timed like the data.
set input_delay_max   375
set input_delay_min   40
set output_delay_max  375
set output_delay_min  -20

set data_inputs  [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay  -max $input_delay_max  -clock i_clk $data_inputs
set_input_delay  -min $input_delay_min  -clock i_clk $data_inputs
set_output_delay -max $output_delay_max -clock i_clk $data_outputs
set_output_delay -min $output_delay_min -clock i_clk $data_outputs

# ============================================================================
# Drive and load
# ============================================================================
set port_driver    BUFx2_ASAP7_75t_R
set port_load      3.0

set_driving_cell -lib_cell $port_driver -pin Y $data_inputs
set_load $port_load $data_outputs

# ============================================================================
# SRAM macros
# ============================================================================
# The fakeram macros have one Liberty view (typical corner), which both the
# slow and the fast corner read. Their pin timing is therefore the typical
# figure at both corners, so macro paths are timed optimistically at the slow
# corner and pessimistically for hold at the fast one. No exception is set.
