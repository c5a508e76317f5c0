# Timing constraints of one core-domain unit synthesized on its own (make synth SYNTH_TOP=...):
# ASAP7, time in picoseconds. The unit's clock port is clk at 500 MHz; every other input and
# output is timed against it with a quarter of the period outside the unit on each side, as the
# unit's neighbours register their interface signals (doc/interfaces.rst, conventions).
current_design [current_design]
create_clock -name clk -period 2000 [get_ports clk]
set io_delay 500
set_input_delay $io_delay -clock clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay $io_delay -clock clk [all_outputs]
