+incdir+rtl/include
+incdir+rtl/common
-f rtl/common/common.f
-f rtl/store/store.f
-f dv/models/models.f
dv/checkers/pal_cell_queue_chk.sv
dv/unit/cell_queue/tb.sv
