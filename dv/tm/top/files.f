+incdir+rtl/tm/include
+incdir+dv/tm/env
+incdir+dv/tm/tests
-f rtl/pal_tm.f
-f dv/models/models.f
dv/tm/checkers/pal_tm_in_chk.sv
dv/tm/checkers/pal_tm_adm_chk.sv
dv/tm/checkers/pal_tm_buf_chk.sv
dv/tm/checkers/pal_tm_qm_chk.sv
dv/tm/checkers/pal_tm_sch_chk.sv
dv/tm/checkers/pal_tm_out_chk.sv
dv/tm/env/pal_tm_if.sv
dv/tm/env/pal_tm_env_pkg.sv
dv/tm/tests/pal_tm_tests_pkg.sv
dv/tm/top/tb.sv
