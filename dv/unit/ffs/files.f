+incdir+rtl/include
-f rtl/common/common.f
dv/unit/ffs/tb.sv
