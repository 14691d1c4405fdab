+incdir+rtl/flink/include
-f rtl/flink/lnk/lnk.f
dv/flink/checkers/pal_fl_lnk_chk.sv
dv/flink/unit/lnk/tb.sv
