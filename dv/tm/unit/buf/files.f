+incdir+rtl/tm/include
+incdir+rtl/common
-f rtl/common/common.f
-f dv/models/models.f
-f rtl/tm/buf/buf.f
dv/tm/checkers/pal_tm_buf_chk.sv
dv/tm/unit/buf/tb.sv
