+incdir+rtl/include
+incdir+rtl/common
-f rtl/common/common.f
-f rtl/pack/pack.f
dv/checkers/pal_pack_chk.sv
dv/unit/pack/tb.sv
