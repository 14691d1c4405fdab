+incdir+rtl/tm/include
+incdir+rtl/common
-f rtl/common/common.f
-f dv/models/models.f
-f rtl/tm/sch/sch.f
-f rtl/tm/out/out.f
dv/tm/checkers/pal_tm_sch_chk.sv
dv/tm/checkers/pal_tm_out_chk.sv
dv/tm/unit/sch/tb.sv
