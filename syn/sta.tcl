# Timing of the synthesized netlist at the slow corner (OpenSTA), before placement: ideal
# clock, no wire load. Environment: STF_SYN_DIR (results of make synth), STF_LIBS, STF_SDC.
set dir $::env(STF_SYN_DIR)
foreach lib $::env(STF_LIBS) {
  read_liberty $lib
}
read_verilog $dir/1_2_yosys.v
link_design stf_top
read_sdc $::env(STF_SDC)

# Data pins only: the reset net is one unbuffered net to every flop until placement
# buffers it, so its paths mean nothing here; they are timed after placement.
set_false_path -from [get_ports i_rst_n]

set rpt $dir/timing
report_worst_slack -max -digits 1 > $rpt/wns.rpt
report_tns -digits 1 > $rpt/tns.rpt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format summary > $rpt/worst20.rpt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $rpt/worst20_full.rpt
report_checks -path_delay max -group_path_count 20000 -endpoint_path_count 1 \
  -slack_max 0 -format end > $rpt/failing_endpoints.rpt
