// Integration testbench sources

// Both blocks
-f rtl/pyr.f
-f rtl/pyr_rename.f

// Testbench, reusing the register file's models
-Idv/env
-Idv/tests
-Idv/checkers
-Idv/integ
dv/tb/pyr_tb_if.sv
dv/env/pyr_tb_pkg.sv
dv/integ/pyr_int_if.sv
dv/integ/pyr_int_pkg.sv
dv/integ/pyr_int_top.sv

// Register file checkers and cover points, bound as in its own testbench
dv/checkers/pyr_checkers.vlt
dv/coverage/pyr_cover.vlt
dv/checkers/pyr_bank_read_chk.sv
dv/checkers/pyr_bank_write_chk.sv
dv/checkers/pyr_byp_chk.sv
dv/checkers/pyr_drop_chk.sv
dv/checkers/pyr_fill_chk.sv
dv/checkers/pyr_guard_chk.sv
dv/checkers/pyr_progress_chk.sv
dv/checkers/pyr_top_chk.sv
dv/checkers/pyr_write_chk.sv
dv/checkers/pyr_write_mon.sv
dv/coverage/pyr_cover.sv
dv/checkers/pyr_binds.sv
