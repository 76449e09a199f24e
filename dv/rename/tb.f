-f rtl/pyr_rename.f
-f dv/rename/bench.f
