+incdir+rtl/common
rtl/common/pal_ram_sp.v
rtl/common/pal_ram_1r1w.v
rtl/common/pal_crc32_slice.v
rtl/common/pal_crc32_shift.v
rtl/common/pal_fifo.v
rtl/common/pal_skid.v
rtl/common/pal_rr_arb.v
rtl/common/pal_ffs.v
