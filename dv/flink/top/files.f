+incdir+rtl/flink/include
+incdir+dv/flink/env
+incdir+dv/flink/tests
-f rtl/pal_flink.f
-f dv/models/models.f
dv/flink/model/pal_fl_ref_pkg.sv
dv/flink/checkers/pal_fl_tx_chk.sv
dv/flink/checkers/pal_fl_rpl_chk.sv
dv/flink/checkers/pal_fl_enc_chk.sv
dv/flink/checkers/pal_fl_dec_chk.sv
dv/flink/checkers/pal_fl_rx_chk.sv
dv/flink/checkers/pal_fl_lnk_chk.sv
dv/checkers/pal_fifo_chk.sv
dv/checkers/pal_skid_chk.sv
dv/flink/env/pal_fl_if.sv
dv/flink/env/pal_fl_env_pkg.sv
dv/flink/tests/pal_fl_tests_pkg.sv
dv/flink/top/tb.sv
