+incdir+rtl/flink/include
-f dv/gls/cells.f
-f dv/models/models.f
dv/flink/gls/reset_x.sv
