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
# Hold: the receiving block owns it. An input may change right at the edge (minimum
# delay 0: a flop launch, no clk-to-q credited), so a block's hold repair covers its flop
# hold on every input path; a driver only has to launch after the edge (output minimum 0).
# The delays count from the clock at the block's flops (one flop's clock pin stands for
# them), not at its clock port: the top-level clock tree is to clock every block's flops
# at the same time, so a driving flop fires when this block's flops do. From the port, a
# block would buy its whole clock insertion in hold buffers on each input (past the
# flow's buffer cap on the stf_csr counter lanes).
set clock_ref {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  # a standard-cell flop (CLK), not a RAM macro (clk), whose clock tree is apart
  if {[string match */CLK [get_full_name $pin]]} {
    set clock_ref [list -reference_pin $pin]
    break
  }
}
set_input_delay -max $block_delay -clock i_clk {*}$clock_ref $data_inputs
set_input_delay -min 0 -clock i_clk {*}$clock_ref $data_inputs
set_output_delay -max $block_delay -clock i_clk {*}$clock_ref [all_outputs]
set_output_delay -min 0 -clock i_clk {*}$clock_ref [all_outputs]

# Each input is driven by a small buffer; each output drives a few cell inputs and a short
# wire (3 fF, ASAP7 loads are in fF).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3 [all_outputs]
