+incdir+rtl/include
+incdir+rtl/common
-f rtl/common/common.f
-f dv/models/models.f
-f rtl/rpl/rpl.f
dv/checkers/pal_rpl_chk.sv
dv/unit/rpl/tb.sv
