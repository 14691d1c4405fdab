rtl/flink/dec/pal_fl_dec_frame.v
rtl/flink/dec/pal_fl_dec_loc.v
rtl/flink/dec/pal_fl_dec_store.v
rtl/flink/dec/pal_fl_dec_check.v
rtl/flink/dec/pal_fl_dec_out.v
rtl/flink/dec/pal_fl_dec.v
