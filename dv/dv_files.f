// Top-level verification sources in compile order (paths from the repository root)
+incdir+dv/env
dv/env/stf_dv_if.sv
dv/env/stf_dv_pkg.sv
dv/tb/tb_top.sv
