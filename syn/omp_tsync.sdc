# Omphacite-TSN time synchronization core constraints, ASAP7 units (ps, fF)

# The core names its clock clk, the units clk_i
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports -quiet {clk clk_i}]

# Port budgets
# The PCS, the fabric, the APB master and the interrupt controller launch and
# capture on clk and spend up to 30% of the period on their own side of each
# port, as the port assumes of them. Their earliest change comes 5% after the
# edge, and they want our outputs held for 5% after it.
set io_max [expr {0.30 * $clk_period}]
set io_min [expr {0.05 * $clk_period}]
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min [expr {-$io_min}] -clock clk [all_outputs]

# Time bus and the taps
# ptp_time_o drives ptp_time_i of every port. xgmii_tx_i taps the word that
# each port drives to its PCS, and the receive word, the clock enables and the
# phases come from each port's PCS, which sits next to its port. All of them
# cross the chip, so we split the period three ways:
# 35% for the sending block from its clock edge to its pin, 45% for the route
# and the clock skew between the blocks, and 20% for the receiving block from
# its pin to its registers. The sender needs the larger share because its own
# clock tree takes about 250 ps of it before the register launches, while the
# receiver's tree only adds to its time. The port's constraints use the same
# split. The hold budgets stay those of the other ports, because the route
# only delays the earliest change, as long as the skew between the blocks
# stays below the route's own shortest delay.
set send_share  [expr {0.35 * $clk_period}]
set route_share [expr {0.45 * $clk_period}]
set time_out [get_ports {ptp_time_o*}]
set tap_inputs [get_ports {xgmii_tx_i* tx_ce_i* tx_phase_i* xgmii_rx_i* rx_ce_i* rx_phase_i*}]

set_output_delay -max [expr {$clk_period - $send_share}] -clock clk $time_out
set_input_delay -max [expr {$send_share + $route_share}] -clock clk $tap_inputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The time bus splits at our pin into one branch per port, four at the
# default size. We take each branch as 50 um of signal wire (0.17 fF/um)
# ending in a repeater of 1 fF.
set port_count 4
set branch_load [expr {50 * 0.17 + 1.0}]
set_load [expr {$port_count * $branch_load}] $time_out

# Reset tree
# Both synchronized resets stay unbuffered until placement, so recovery and
# removal at the asynchronous pins are cut here. The layout lifts this
# exception once the trees are buffered, and rst_n and time_rst_n then count
# as data inputs with the budgets above.
set_false_path -to [all_registers -async_pins]
