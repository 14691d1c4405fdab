+incdir+rtl/tm/include
+incdir+rtl/common
-f rtl/common/common.f
-f dv/models/models.f
-f rtl/tm/adm/adm.f
dv/tm/checkers/pal_tm_adm_chk.sv
dv/tm/unit/adm/tb.sv
