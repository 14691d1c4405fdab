rtl/store/pal_cell_bitmap.v
rtl/store/pal_cell_store.v
rtl/store/pal_cell_queue.v
