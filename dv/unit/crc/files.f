+incdir+rtl/include
+incdir+rtl/common
-f rtl/common/common.f
dv/unit/crc/tb.sv
