+incdir+rtl/include
+incdir+rtl/common
-f rtl/common/common.f
-f dv/models/models.f
dv/unit/ram/tb.sv
