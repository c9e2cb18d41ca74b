# Layout constraints of one block (make pnr): the clock of syn/constraints.sdc, and the
# budgets of a block inside stf_top, which replace that file's host-facing ones.
source $::env(STF_SDC_SHARED)

# A block's ports meet another block's (or the host's) flops through top-level wires. Of
# each block-to-block path's period the driving block takes 30 % (its flop to its output
# port), the top-level route 40 % and the receiving block 30 % (its input port to a flop):
# a maximum input and output delay of 0.7 T on every port. A path that runs through a
# block from input to output cannot meet this; it needs a register at one side. A port
# driven from stf_top's own ports gets the same 0.7 T: the host's 0.3 T and the route.
set block_delay [expr {0.70 * $clk_period}]
set_input_delay -max $block_delay -clock i_clk $data_inputs
set_output_delay -max $block_delay -clock i_clk [all_outputs]
# Hold: the receiving block owns it. An input may change right at the edge (minimum
# delay 0: a flop launch, with no clk-to-q and no clock insertion of the driving block
# credited), so a block's hold repair covers its own clock insertion and flop hold on
# every input path; a driver then only has to launch after the edge (output minimum 0).
set_input_delay -min 0 -clock i_clk $data_inputs
set_output_delay -min 0 -clock i_clk [all_outputs]

# Each input is driven by a small buffer; each output drives a few cell inputs and a short
# wire (3 fF, ASAP7 loads are in fF).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3 [all_outputs]
