# Bolan-IMUX timing constraints (ASAP7 times in picoseconds)

set clock_port i_clk
set clock_period 2222

create_clock -name i_clk -period $clock_period [get_ports $clock_port]

# Port budget
# Every port is assumed to face a register in the neighbouring block, so a
# quarter of the period goes to the wire and that block's own logic.
# For hold, an output must stay stable for the receiving register's hold
# time plus a margin after the edge, which a negative minimum output delay
# of that size asks for. Every output then changes no earlier than io_hold
# after the edge, and that is the minimum delay the inputs can rely on.
set io_max [expr {0.25 * $clock_period}]
# 20 ps of hold at the receiving register and 20 ps of margin
set io_hold 40

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]

set_input_delay -clock i_clk -max $io_max $data_inputs
set_input_delay -clock i_clk -min $io_hold $data_inputs
set_output_delay -clock i_clk -max $io_max [all_outputs]
set_output_delay -clock i_clk -min [expr {-$io_hold}] [all_outputs]
