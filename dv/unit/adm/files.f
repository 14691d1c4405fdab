+incdir+rtl/include
+incdir+rtl/common
-f rtl/common/common.f
-f rtl/store/store.f
-f rtl/adm/adm.f
-f dv/models/models.f
dv/checkers/pal_cell_store_chk.sv
dv/checkers/pal_cell_queue_chk.sv
dv/checkers/pal_adm_chk.sv
dv/unit/adm/tb.sv
