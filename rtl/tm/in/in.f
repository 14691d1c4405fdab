rtl/tm/in/pal_tm_in.v
