# Cell buffer and queue manager proofs at 8 cells (2 banks of 4 rows), 2
# queues, a cap of 2 reserved cells per bank and a walker FIFO of 2, read
# from the include files in formal/tm_buf/include
#
# cells and order are bounded proofs. cells (ownership, bitmaps, reserved
# and free counts) holds to depth 13 and order (side fields, per-queue
# order, read returns) to depth 15. They run at once and take about three
# minutes on the shared machine. PDR was tried on both and had closed
# neither after five minutes. reach covers the events that these depths
# must reach, all by step 10.

[tasks]
cells
order
reach

[options]
cells: mode bmc
cells: depth 13
order: mode bmc
order: depth 15
reach: mode cover
reach: depth 13

[engines]
cells: abc bmc3
order: abc bmc3
reach: smtbmc yices

[script]
cells: read_slang -I fv -I rtl -D PROVE_CELLS pal_ram_sp.v pal_ffs.v pal_fifo.v pal_cell_bitmap.v pal_tm_buf_walk.v pal_tm_buf_alloc.v pal_tm_buf.v pal_tm_qm.v pal_tm_buf_fv.sv --top pal_tm_buf_fv
order: read_slang -I fv -I rtl -D PROVE_ORDER pal_ram_sp.v pal_ffs.v pal_fifo.v pal_cell_bitmap.v pal_tm_buf_walk.v pal_tm_buf_alloc.v pal_tm_buf.v pal_tm_qm.v pal_tm_buf_fv.sv --top pal_tm_buf_fv
reach: read_slang -I fv -I rtl -D COVER_REACH pal_ram_sp.v pal_ffs.v pal_fifo.v pal_cell_bitmap.v pal_tm_buf_walk.v pal_tm_buf_alloc.v pal_tm_buf.v pal_tm_qm.v pal_tm_buf_fv.sv --top pal_tm_buf_fv
prep -top pal_tm_buf_fv
flatten
memory_map
opt -fast

[files]
fv/pal_tm_params.vh formal/tm_buf/include/pal_tm_params.vh
fv/pal_tm_cell.vh formal/tm_buf/include/pal_tm_cell.vh
rtl/pal_tm_params.vh rtl/tm/include/pal_tm_params.vh
rtl/pal_tm_cell.vh rtl/tm/include/pal_tm_cell.vh
rtl/common/pal_ram_sp.v
rtl/common/pal_ffs.v
rtl/common/pal_fifo.v
rtl/store/pal_cell_bitmap.v
rtl/tm/buf/pal_tm_buf_walk.v
rtl/tm/buf/pal_tm_buf_alloc.v
rtl/tm/buf/pal_tm_buf.v
rtl/tm/qm/pal_tm_qm.v
formal/tm_buf/pal_tm_buf_fv.sv
