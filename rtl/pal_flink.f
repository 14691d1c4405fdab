+incdir+rtl/flink/include
-f rtl/common/common.f
-f rtl/flink/tx/tx.f
-f rtl/flink/rpl/rpl.f
-f rtl/flink/enc/enc.f
-f rtl/flink/dec/dec.f
-f rtl/flink/rx/rx.f
-f rtl/flink/lnk/lnk.f
rtl/flink/top/pal_flink.v
