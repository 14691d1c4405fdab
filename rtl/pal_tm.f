+incdir+rtl/tm/include
-f rtl/common/common.f
-f rtl/tm/in/in.f
-f rtl/tm/adm/adm.f
-f rtl/tm/buf/buf.f
-f rtl/tm/qm/qm.f
-f rtl/tm/sch/sch.f
-f rtl/tm/out/out.f
-f rtl/tm/regs/regs.f
rtl/tm/top/pal_tm.v
