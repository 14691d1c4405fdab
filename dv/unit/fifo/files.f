+incdir+rtl/include
+incdir+rtl/common
-f rtl/common/common.f
dv/checkers/pal_fifo_chk.sv
dv/unit/fifo/tb.sv
