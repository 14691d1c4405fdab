+incdir+rtl/flink/include
+incdir+rtl/common
-f rtl/common/common.f
-f dv/models/models.f
-f rtl/flink/tx/tx.f
dv/flink/checkers/pal_fl_tx_chk.sv
dv/flink/unit/tx/tb.sv
