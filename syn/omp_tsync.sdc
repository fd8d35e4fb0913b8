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

# The transmit taps watch the word that each port drives to its PCS. The
# port's own constraints let that word settle as late as 30% before the edge
# and hold it for 5% after, so we take it 70% into the cycle.
set tx_word [get_ports {xgmii_tx_i*}]
set_input_delay -max [expr {$clk_period - $io_max}] -clock clk $tx_word
set_input_delay -min $io_min -clock clk $tx_word

# Every port times ptp_time_i as arriving 30% into the cycle, so ptp_time_o
# must reach their pins by then, the wire across the chip included. Its
# earliest change must come 5% after the edge, as for the other outputs.
set time_out [get_ports {ptp_time_o*}]
set_output_delay -max [expr {$clk_period - $io_max}] -clock clk $time_out
set_output_delay -min [expr {-$io_min}] -clock clk $time_out

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Reset tree
# Both synchronized resets stay unbuffered until placement, so recovery and
# removal at the asynchronous pins are cut here. The layout lifts this
# exception once the trees are buffered, and rst_n and time_rst_n then count
# as data inputs with the budgets above.
set_false_path -to [all_registers -async_pins]
