+incdir+rtl/include
-f rtl/lnk/lnk.f
dv/checkers/pal_lnk_chk.sv
dv/unit/lnk/tb.sv
