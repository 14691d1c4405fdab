rtl/flink/rpl/pal_fl_rpl_buf.v
rtl/flink/rpl/pal_fl_rpl.v
