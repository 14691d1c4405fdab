+incdir+rtl/tm/include
+incdir+rtl/common
-f rtl/common/common.f
-f dv/models/models.f
-f rtl/tm/in/in.f
dv/tm/checkers/pal_tm_in_chk.sv
dv/tm/unit/in/tb.sv
