+incdir+rtl/flink/include
+incdir+rtl/common
-f rtl/common/common.f
-f dv/models/models.f
-f rtl/flink/rx/rx.f
dv/flink/checkers/pal_fl_rx_chk.sv
dv/flink/unit/rx/tb.sv
