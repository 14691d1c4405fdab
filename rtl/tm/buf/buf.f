rtl/store/pal_cell_bitmap.v
rtl/tm/buf/pal_tm_buf_alloc.v
rtl/tm/buf/pal_tm_buf_walk.v
rtl/tm/buf/pal_tm_buf.v
