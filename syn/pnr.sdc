# Layout constraints of one block (make pnr): the shared clock and I/O budgets of
# syn/constraints.sdc, plus the boundary drive and load a block sees inside stf_top.
source $::env(STF_SDC_SHARED)

# A block's ports face another block's flops through top-level wires: each side keeps the
# 30 % budget of syn/constraints.sdc, the remaining 40 % is the top-level route. Each
# input is driven by a small buffer; each output drives a few cell inputs and a short
# wire (3 fF, ASAP7 loads are in fF).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3 [all_outputs]
