+incdir+rtl/include
+incdir+rtl/common
+incdir+dv/env
+incdir+dv/tests
-f dv/gls/cells.f
-f dv/models/models.f
dv/model/pal_link_pkg.sv
dv/top/pal_top_pkg.sv
dv/top/pal_tb_if.sv
dv/env/pal_env_pkg.sv
dv/tests/pal_tests_pkg.sv
dv/top/pal_bridge_pair.sv
dv/top/tb.sv
