+incdir+rtl/include
+incdir+rtl/common
-f rtl/common/common.f
-f rtl/store/store.f
-f rtl/adm/adm.f
-f rtl/pack/pack.f
-f rtl/rpl/rpl.f
-f rtl/rxchk/rxchk.f
-f rtl/coal/coal.f
-f rtl/rxbuf/rxbuf.f
-f rtl/lnk/lnk.f
rtl/top/pal_bridge.v
