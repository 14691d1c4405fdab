rtl/flink/rx/pal_fl_rx_buf.v
rtl/flink/rx/pal_fl_rx_nakq.v
rtl/flink/rx/pal_fl_rx.v
