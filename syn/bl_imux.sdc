# Bolan-IMUX timing constraints (ASAP7 times in picoseconds)

set clock_port i_clk
set clock_period 2222

create_clock -name i_clk -period $clock_period [get_ports $clock_port]

# Port budget
# Every port is assumed to face a register in the neighbouring block, so a
# quarter of the period goes to the wire and that block's own logic. The
# minimum values keep a little hold margin at the far end.
set io_max [expr {0.25 * $clock_period}]
set io_min 50

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]

set_input_delay -clock i_clk -max $io_max $data_inputs
set_input_delay -clock i_clk -min $io_min $data_inputs
set_output_delay -clock i_clk -max $io_max [all_outputs]
set_output_delay -clock i_clk -min $io_min [all_outputs]
