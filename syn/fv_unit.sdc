# Timing constraints of one core-domain unit synthesized on its own (make synth SYNTH_TOP=...):
# ASAP7, time in picoseconds. The unit's clock port is clk at 500 MHz; every other input and
# output is timed against it. Maximum (setup): a quarter of the period outside the unit on each
# side, as the unit's neighbours register their interface signals (doc/interfaces.rst,
# conventions). Minimum (hold): 0, a neighbour's flop launching or capturing at the clock edge.
current_design [current_design]
create_clock -name clk -period 2000 [get_ports clk]
set io_delay 500
set fv_data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $io_delay -clock clk $fv_data_inputs
set_input_delay -min 0 -clock clk $fv_data_inputs
set_output_delay -max $io_delay -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
# Clock uncertainty: 5 % of the period for setup (jitter and, before clock-tree synthesis, the
# skew to the neighbours' flops), 20 ps for hold; as syn/fv_venc.sdc.
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]
# Inputs driven by the platform's smallest buffer (BUFx2_ASAP7_75t_R, its MIN_BUF_CELL);
# outputs loaded with 3.898 fF (the platform's ABC_LOAD_IN_FF); as syn/fv_venc.sdc.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $fv_data_inputs
set_load 3.898 [all_outputs]
