+incdir+rtl/include
+incdir+rtl/common
-f rtl/common/common.f
-f rtl/coal/coal.f
dv/checkers/pal_coal_chk.sv
dv/unit/coal/tb.sv
