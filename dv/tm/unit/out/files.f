+incdir+rtl/tm/include
+incdir+rtl/common
-f rtl/common/common.f
-f dv/models/models.f
-f rtl/tm/out/out.f
dv/tm/checkers/pal_tm_out_chk.sv
dv/tm/unit/out/tb.sv
