rtl/flink/enc/pal_fl_enc_tail.v
rtl/flink/enc/pal_fl_enc.v
