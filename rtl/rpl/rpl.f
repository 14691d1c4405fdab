rtl/rpl/pal_rpl.v
