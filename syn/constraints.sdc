# stf_top timing constraints, ASAP7 (times in ps): one clock, 425 MHz.
set clk_period 2353
create_clock -name i_clk -period $clk_period [get_ports i_clk]

# The ports face registered logic in the host SoC; each side gets 30 % of the period
# (the other 70 % is the host's) so that both sides close with a flop and a short
# route at the boundary. i_rst_n is timed as a data input; it is unbuffered until
# placement (repair_design), so the synthesis timing of make synth leaves it out.
set io_delay [expr {0.30 * $clk_period}]
set data_inputs [all_inputs -no_clocks]
set_input_delay $io_delay -clock i_clk $data_inputs
set_output_delay $io_delay -clock i_clk [all_outputs]
