# Flit link replay controller proofs at 4-bit sequence numbers, with the
# transmit control, which holds the window rule
#
# Both tasks are unbounded proofs. The window task has a buffer of 4
# flits, a queue of 2 ranges and a window register from 1 to 4. The replay
# task has a buffer of 2 flits, so that entries are reused often, and takes
# about five minutes; with a buffer of 4 flits PDR had not converged after
# five. Both assume an encoder that keeps boundaries four cycles apart and
# takes a presented replay ahead of a new flit, a decoder that passes only
# acks and ranges in the sender's range, settings held at one value, and a
# replay timer of 4 to 12 cycles.

[tasks]
window
replay

[options]
mode prove

[engines]
abc pdr

[script]
window: read_slang -I . -D PROVE_WINDOW pal_ram_sp.v pal_ram_1r1w.v pal_fl_tx_ctl.v pal_fl_rpl_buf.v pal_fl_rpl.v pal_fl_rpl_fv.sv --top pal_fl_rpl_fv
replay: read_slang -I . -D PROVE_REPLAY pal_ram_sp.v pal_ram_1r1w.v pal_fl_tx_ctl.v pal_fl_rpl_buf.v pal_fl_rpl.v pal_fl_rpl_fv.sv --top pal_fl_rpl_fv
prep -top pal_fl_rpl_fv

[files]
rtl/flink/include/pal_fl_params.vh
rtl/flink/include/pal_fl_flit.vh
rtl/common/pal_ram_sp.v
rtl/common/pal_ram_1r1w.v
rtl/flink/tx/pal_fl_tx_ctl.v
rtl/flink/rpl/pal_fl_rpl_buf.v
rtl/flink/rpl/pal_fl_rpl.v
formal/fl_rpl/pal_fl_rpl_fv.sv
