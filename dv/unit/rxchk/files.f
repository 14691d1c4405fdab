+incdir+rtl/include
+incdir+rtl/common
-f rtl/common/common.f
-f rtl/rxchk/rxchk.f
dv/checkers/pal_rxchk_chk.sv
dv/unit/rxchk/tb.sv
