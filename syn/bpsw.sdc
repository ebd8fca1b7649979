# Baffin-PSW unit constraints

set clk_period 1667
set clk_name core_clock

# Core clock at 600 MHz
create_clock -name $clk_name -period $clk_period [get_ports i_clk]
set_clock_uncertainty 20 [get_clocks $clk_name]

# Port budgets
# Each side of a unit boundary gets 30 percent of the cycle. Inputs change no earlier
# than 5 percent of the cycle after the edge, and outputs must hold for 2 percent of it.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {0.30 * $clk_period}] -clock $clk_name $data_inputs
set_input_delay -min [expr {0.05 * $clk_period}] -clock $clk_name $data_inputs
set_output_delay -max [expr {0.30 * $clk_period}] -clock $clk_name [all_outputs]
set_output_delay -min [expr {-0.02 * $clk_period}] -clock $clk_name [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
