# stf_top timing constraints, ASAP7 (times in ps): one clock, 425 MHz.
set clk_period 2353
create_clock -name i_clk -period $clk_period [get_ports i_clk]

# The ports face registered logic in the host SoC, which takes 30 % of the period on its
# side of each port (its flop and route to the boundary): an input arrives, and an output
# is required, 0.3 T from the edge, leaving stf_top 0.7 T. For hold the input's minimum
# delay is 0 (no clk-to-q credited to the host's flop), and the output's minimum is 0:
# the host's receiving flop owns its hold, as a block's does below (syn/pnr.sdc).
# i_rst_n is a data input like the others (synchronous reset).
set io_delay [expr {0.30 * $clk_period}]
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_delay -clock i_clk $data_inputs
set_input_delay -min 0 -clock i_clk $data_inputs
set_output_delay -max $io_delay -clock i_clk [all_outputs]
set_output_delay -min 0 -clock i_clk [all_outputs]
