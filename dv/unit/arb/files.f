+incdir+rtl/include
+incdir+rtl/common
-f rtl/common/common.f
dv/unit/arb/tb.sv
