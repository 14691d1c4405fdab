+incdir+rtl/include
+incdir+rtl/common
-f rtl/common/common.f
dv/checkers/pal_skid_chk.sv
dv/unit/skid/tb.sv
