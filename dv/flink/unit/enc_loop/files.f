+incdir+rtl/flink/include
-f rtl/common/common.f
-f rtl/flink/enc/enc.f
-f rtl/flink/dec/dec.f
dv/flink/checkers/pal_fl_enc_chk.sv
dv/flink/checkers/pal_fl_dec_chk.sv
dv/flink/unit/enc_loop/tb.sv
