rtl/flink/lnk/pal_fl_lnk_regs.v
rtl/flink/lnk/pal_fl_lnk.v
