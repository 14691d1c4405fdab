+incdir+rtl/include
-f rtl/common/common.f
dv/unit/arb/tb.sv
