+incdir+rtl/include
+incdir+rtl/common
-f rtl/common/common.f
-f rtl/store/store.f
-f dv/models/models.f
dv/checkers/pal_cell_store_chk.sv
dv/unit/cell_store/tb.sv
