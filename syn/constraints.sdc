# =============================================================================
# constraints.sdc : Sunrise-ES timing constraints, ASAP7 (ps)
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_period      2604
set io_delay_max    520
set io_delay_min    50
set port_load       3.898
set driving_cell    BUFx2_ASAP7_75t_R

create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
set data_inputs [all_inputs -no_clocks]

set_driving_cell -lib_cell $driving_cell $data_inputs
set_load $port_load [all_outputs]

set_input_delay  -clock clk -max $io_delay_max $data_inputs
set_input_delay  -clock clk -min $io_delay_min $data_inputs
set_output_delay -clock clk -max $io_delay_max [all_outputs]
set_output_delay -clock clk -min $io_delay_min [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------
# The synchronous reset fans out unbuffered to every control flop until the
# reset tree is built at placement, so its net delay means nothing here. The
# port keeps its input delays for layout, and only its paths are cut.
set_false_path -from [get_ports rst_n]
