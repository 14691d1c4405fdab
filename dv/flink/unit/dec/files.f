+incdir+rtl/flink/include
+incdir+rtl/common
-f rtl/common/common.f
-f dv/models/models.f
-f rtl/flink/dec/dec.f
dv/flink/model/pal_fl_ref_pkg.sv
dv/flink/checkers/pal_fl_dec_chk.sv
dv/flink/unit/dec/tb.sv
