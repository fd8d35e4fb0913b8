# Omphacite-TSN port constraints, ASAP7 units (ps, fF)

# The port names its clock clk, the units clk_i
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports -quiet {clk clk_i}]

# Port budgets
# Neighbours (fabric, PCS, APB master) launch and capture on clk and spend up
# to 30% of the period on their own side of each port. Their registers launch
# behind their own clock trees, like ours, so their earliest change comes 15%
# after the edge. The receiver wants our outputs held for 5% after it.
set io_max [expr {0.30 * $clk_period}]
set io_min [expr {0.05 * $clk_period}]
set in_min [expr {0.15 * $clk_period}]
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $in_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min [expr {-$io_min}] -clock clk [all_outputs]

# Time bus and transmit taps
# ptp_time_i comes from the time synchronization core, and the core also taps
# xgmii_tx_o on its way to the PCS. Both buses cross the chip and are
# registered next to the pin at each end, so we split the period three ways:
# 35% for the sending block from its clock edge to its pin, 45% for the route
# and the clock skew between the blocks, and 20% for the receiving block from
# its pin to its registers. The sender needs the larger share because its own
# clock tree takes about 250 ps of it before the register launches, while the
# receiver's tree only adds to its time. The core's constraints use the same
# split. The hold budgets stay those of the other ports. For ptp_time_i the
# earliest change is the core's hold of 5% plus the route's shortest delay,
# taken as 10% of the period, which is the 15% of the other inputs.
set send_share  [expr {0.35 * $clk_period}]
set route_share [expr {0.45 * $clk_period}]
set time_in [get_ports {ptp_time_i*}]
set tx_word [get_ports {xgmii_tx_o*}]

set_input_delay -max [expr {$send_share + $route_share}] -clock clk $time_in
set_output_delay -max [expr {$clk_period - $send_share}] -clock clk $tx_word

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The transmit word feeds the PCS and a branch towards the core. We take each
# branch as 50 um of signal wire (0.17 fF/um) ending in a repeater of 1 fF.
set branch_load [expr {50 * 0.17 + 1.0}]
set_load [expr {2 * $branch_load}] $tx_word

# Reset tree
# The synchronized reset reaches every register and stays unbuffered until
# placement, so recovery and removal at the asynchronous pins are cut here.
# The layout lifts this exception once the tree is buffered, and rst_n then
# counts as a data input with the budgets above.
set_false_path -to [all_registers -async_pins]
