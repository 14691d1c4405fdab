rtl/tm/out/pal_tm_out_port.v
rtl/tm/out/pal_tm_out.v
