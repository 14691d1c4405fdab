+incdir+rtl/include
+incdir+rtl/common
-f rtl/lnk/lnk.f
dv/checkers/pal_lnk_chk.sv
dv/unit/lnk/tb.sv
