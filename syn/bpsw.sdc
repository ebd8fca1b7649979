# Baffin-PSW unit constraints

set clk_period 1667
set clk_name core_clock

# Core clock at 600 MHz
create_clock -name $clk_name -period $clk_period [get_ports i_clk]
set_clock_uncertainty 20 [get_clocks $clk_name]

# Neighbouring units
# The ports are timed against a virtual clock that stands for the flops of
# the neighbouring units. A balanced clock tree reaches those flops as late
# as this unit's own, so the virtual clock carries that insertion delay as
# source latency, which stays when the flow propagates every clock. bpsw_rx
# measured about 280 ps at the slow corner and 190 ps at the fast corner
# after clock tree synthesis. One figure serves both corners, so at the fast
# corner the hold checks of inputs are about 60 ps optimistic and those of
# outputs about 60 ps pessimistic. The core clock carries the same latency
# while it is ideal, so synthesis and placement see no skew at the ports.
set io_latency 250
create_clock -name io_clock -period $clk_period
set_clock_uncertainty 20 [get_clocks io_clock]
set_clock_latency -source $io_latency [get_clocks io_clock]
set_clock_latency $io_latency [get_clocks $clk_name]

# Port budgets
# Each side of a unit boundary gets 30 percent of the cycle. An input
# changes no earlier than a neighbouring flop's fastest clock-to-output
# delay (about 40 ps), and an output must hold for 2 percent of the cycle.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {0.30 * $clk_period}] -clock io_clock $data_inputs
set_input_delay -min 40 -clock io_clock $data_inputs
set_output_delay -max [expr {0.30 * $clk_period}] -clock io_clock [all_outputs]
set_output_delay -min [expr {-0.02 * $clk_period}] -clock io_clock [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
