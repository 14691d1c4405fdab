rtl/lnk/pal_lnk_regs.v
rtl/lnk/pal_lnk.v
