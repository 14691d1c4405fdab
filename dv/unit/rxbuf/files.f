+incdir+rtl/include
+incdir+rtl/common
-f rtl/common/common.f
-f rtl/store/store.f
-f rtl/rxbuf/rxbuf.f
-f dv/models/models.f
dv/checkers/pal_rxbuf_chk.sv
dv/checkers/pal_rxbuf_egress_chk.sv
dv/unit/rxbuf/tb.sv
