+incdir+rtl/flink/include
+incdir+rtl/common
-f rtl/common/common.f
-f dv/models/models.f
-f rtl/flink/enc/enc.f
dv/flink/model/pal_fl_ref_pkg.sv
dv/flink/checkers/pal_fl_enc_chk.sv
dv/flink/unit/enc/tb.sv
