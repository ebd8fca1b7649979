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

# Cross-unit budgets
# Each crossing below is split at a time after the clock edge. The driving
# unit must present its outputs by the split and the receiving unit has the
# rest of the cycle, so the two budgets of a crossing add up to the period.
# The figures are the boundary times that make synth prints for each unit,
# measured with the port delays at zero: an output's arrival, and an input's
# need, which includes the clock uncertainty. A split is set from the
# measured side and rounded to 10 ps in its favour, a need leaving the
# driver the rest of the cycle and an arrival, with the uncertainty, leaving
# the receiver the rest. The other unit's own make synth checks its share.
proc crossing { driver outputs receiver inputs split } {
  global clk_period
  if { $::env(DESIGN_NAME) == $driver } {
    set ports [get_ports -quiet $outputs]
    if { [llength $ports] > 0 } {
      set_output_delay -max [expr {$clk_period - $split}] -clock io_clock $ports
    }
  }
  if { $::env(DESIGN_NAME) == $receiver } {
    set ports [get_ports -quiet $inputs]
    if { [llength $ports] > 0 } {
      set_input_delay -max $split -clock io_clock $ports
    }
  }
}

# Leaf credit and start status into the read port, which registers it.
# Read-port need 316.9 ps (i_start_stat). Leaf arrival 1,162.0 ps (o_rp_crd).
crossing bpsw_leaf {o_start[*] o_rp_crd[*] o_rp_open[*]} \
  bpsw_ordq {i_start_stat[*] i_lane_crd[*] i_lane_open[*]} 1350

# Leaf answer to a read-port cell, which the read port passes on to the
# next buffer read request. Read-port need 643.3 ps (i_cell_rsp_grant).
# Leaf arrival 103.1 ps (o_rp_rsp_valid, o_rp_rsp_grant).
crossing bpsw_leaf {o_rp_rsp_valid[*] o_rp_rsp_grant[*]} \
  bpsw_ordq {i_cell_rsp_valid i_cell_rsp_grant} 1020

# Buffer read request. Read-port arrival 1052.1 ps (o_rd_ptr), with the
# leaf answer at the unit's input at time zero. The buffer's need for these
# inputs was not measured with this split.
crossing bpsw_ordq {o_rd_valid o_rd_ptr[*] o_rd_skip} \
  bpsw_buf {i_rd_valid[*] i_rd_ptr[*] i_rd_skip[*]} 1080

# Plane decision into the ordering queue's table writes. Ordering-queue
# need 969.0 ps (i_ps_rsp). The plane-selection arrival was not measured
# with this split.
crossing bpsw_plsel {o_rsp_valid[*] o_rsp[*]} \
  bpsw_ordq {i_ps_rsp_valid i_ps_rsp[*]} 690

# Uplink cells from the leaf crossbar into a spine input buffer. Spine
# need 890.3 ps (i_valid). Leaf arrival 358.7 ps (o_up_cell).
crossing bpsw_leaf {o_up_valid[*] o_up_cell[*]} \
  bpsw_spine {i_valid[*] i_cell[*]} 770

# Downlink cells from the spine crossbar into a leaf downlink buffer. Spine
# arrival 572.6 ps (o_cell). Leaf need 972.1 ps (i_dn_cell).
crossing bpsw_spine {o_valid[*] o_cell[*]} \
  bpsw_leaf {i_dn_valid[*] i_dn_cell[*]} 600

# Leaf crossbar lanes into tx staging. Leaf arrival 753.1 ps (o_tx_cell),
# tx need 848.3 ps (i_cell) and 737.8 ps (i_valid). The split follows the
# leaf, whose lanes leave the crossbar unregistered.
crossing bpsw_leaf {o_tx_valid[*] o_tx_cell[*]} \
  bpsw_tx {i_valid[*] i_cell[*]} 780
