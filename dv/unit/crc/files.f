+incdir+rtl/include
-f rtl/common/common.f
dv/unit/crc/tb.sv
