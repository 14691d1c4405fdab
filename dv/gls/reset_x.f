+incdir+rtl/include
+incdir+rtl/common
-f dv/gls/cells.f
-f dv/models/models.f
dv/gls/reset_x.sv
dv/top/pal_bridge_pair.sv
