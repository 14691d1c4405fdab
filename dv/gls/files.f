+incdir+rtl/include
-f dv/gls/cells.f
-f dv/models/models.f
dv/model/pal_link_pkg.sv
dv/top/pal_top_pkg.sv
dv/top/pal_bridge_pair.sv
dv/top/tb.sv
