`verilator_config
// Coverage is read for rtl/ lines and branches and the points of dv/tb/stf_cover.sv only:
// no counters in the environment's classes and the bench top, which run every cycle
coverage_off -file "*dv/env/*"
coverage_off -file "*dv/tb/tb_top.sv"
