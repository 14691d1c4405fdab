+incdir+rtl/tm/include
+incdir+rtl/common
-f rtl/common/common.f
-f dv/models/models.f
-f rtl/tm/qm/qm.f
dv/tm/checkers/pal_tm_qm_chk.sv
dv/tm/unit/qm/tb.sv
