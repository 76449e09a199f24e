+incdir+dv/rename/env
+incdir+dv/rename/tests
dv/rename/pyr_ren_tb_if.sv
dv/rename/env/pyr_ren_tb_pkg.sv
dv/rename/pyr_ren_tb_top.sv
