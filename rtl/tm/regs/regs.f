rtl/tm/regs/pal_tm_regs.v
