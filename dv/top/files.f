+incdir+rtl/include
+incdir+rtl/common
+incdir+dv/env
+incdir+dv/tests
-f rtl/pal_bridge.f
-f dv/models/models.f
dv/checkers/pal_adm_chk.sv
dv/checkers/pal_bridge_chk.sv
dv/checkers/pal_cell_queue_chk.sv
dv/checkers/pal_cell_store_chk.sv
dv/checkers/pal_coal_chk.sv
dv/checkers/pal_fifo_chk.sv
dv/checkers/pal_lnk_chk.sv
dv/checkers/pal_pack_chk.sv
dv/checkers/pal_rpl_chk.sv
dv/checkers/pal_rxbuf_chk.sv
dv/checkers/pal_rxbuf_egress_chk.sv
dv/checkers/pal_rxchk_chk.sv
dv/checkers/pal_skid_chk.sv
dv/model/pal_link_pkg.sv
dv/top/pal_top_pkg.sv
dv/top/pal_tb_if.sv
dv/env/pal_env_pkg.sv
dv/tests/pal_tests_pkg.sv
dv/top/pal_bridge_pair.sv
dv/top/tb.sv
