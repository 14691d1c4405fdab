+incdir+rtl/flink/include
+incdir+rtl/common
-f rtl/common/common.f
-f dv/models/models.f
-f rtl/flink/tx/tx.f
-f rtl/flink/rpl/rpl.f
dv/flink/checkers/pal_fl_tx_chk.sv
dv/flink/checkers/pal_fl_rpl_chk.sv
dv/flink/unit/txrpl/tb.sv
