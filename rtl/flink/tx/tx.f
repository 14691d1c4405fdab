rtl/flink/tx/pal_fl_par_slice.v
rtl/flink/tx/pal_fl_tx_ctl.v
rtl/flink/tx/pal_fl_tx.v
