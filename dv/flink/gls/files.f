+incdir+rtl/flink/include
+incdir+dv/flink/env
+incdir+dv/flink/tests
-f dv/gls/cells.f
-f dv/models/models.f
dv/flink/model/pal_fl_ref_pkg.sv
dv/flink/env/pal_fl_if.sv
dv/flink/env/pal_fl_env_pkg.sv
dv/flink/tests/pal_fl_tests_pkg.sv
dv/flink/top/tb.sv
