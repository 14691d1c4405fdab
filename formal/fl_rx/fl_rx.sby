# Receive sequencer proofs at 4-bit sequence numbers
#
# control: E never passes a missing number, E-D stays within the window and
# every presented NAK lies above the ack it travels with. Window of 4, NAK
# queue of 2, ranges of up to 2. Unbounded, closed by PDR in about a
# minute and a half on the shared machine.
#
# order: delivered flits come in order, each once, with the beats they
# arrived with. ownership: no write lands on a live buffer entry. Both are
# bounded proofs at a window of 2 (a buffer of 4 rows, reused within the
# depth): order to depth 28 and ownership to depth 22, which BMC reached in
# 15 to 90 seconds each on the shared machine. PDR was tried on both at a
# window of 4 and had closed neither when stopped, ownership after 8
# minutes and order after 24.
#
# span: a cover that E-D reaches the window of 4. A cover of E held there
# with its next flit already in (-D COVER_HOLD, smtbmc with yices) found no
# trace through step 58 in a run by hand stopped after 25 minutes, as the
# receive pipeline model predicts. That run predates the hole timer's last
# change, which touches neither E, D nor the bitmap.

[tasks]
control
order
ownership
span

[options]
control: mode prove
order: mode bmc
order: depth 28
ownership: mode bmc
ownership: depth 22
span: mode cover
span: depth 30

[engines]
control: abc pdr
order: abc bmc3
ownership: abc bmc3
span: smtbmc yices

[script]
control: read_slang -I . -D PROVE_CONTROL pal_ram_sp.v pal_ffs.v pal_fl_rx_buf.v pal_fl_rx_nakq.v pal_fl_rx.v pal_fl_rx_fv.sv --top pal_fl_rx_fv
order: read_slang -I . -D PROVE_ORDER -D FV_WINDOW2 pal_ram_sp.v pal_ffs.v pal_fl_rx_buf.v pal_fl_rx_nakq.v pal_fl_rx.v pal_fl_rx_fv.sv --top pal_fl_rx_fv
ownership: read_slang -I . -D PROVE_OWNERSHIP -D FV_WINDOW2 pal_ram_sp.v pal_ffs.v pal_fl_rx_buf.v pal_fl_rx_nakq.v pal_fl_rx.v pal_fl_rx_fv.sv --top pal_fl_rx_fv
span: read_slang -I . -D COVER_SPAN pal_ram_sp.v pal_ffs.v pal_fl_rx_buf.v pal_fl_rx_nakq.v pal_fl_rx.v pal_fl_rx_fv.sv --top pal_fl_rx_fv
prep -top pal_fl_rx_fv
flatten
techmap t:$shiftx t:$shift
opt -fast
setundef -anyseq

[files]
rtl/flink/include/pal_fl_params.vh
rtl/flink/include/pal_fl_flit.vh
rtl/common/pal_ram_sp.v
rtl/common/pal_ffs.v
rtl/flink/rx/pal_fl_rx_buf.v
rtl/flink/rx/pal_fl_rx_nakq.v
rtl/flink/rx/pal_fl_rx.v
formal/fl_rx/pal_fl_rx_fv.sv
