`verilator_config

// The include files define the whole flit layout, register map and sizes,
// and each module uses only part of them.
lint_off -rule UNUSEDPARAM

// A word narrower than the macro columns leaves pad bits in the read row
// that are never used.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/pal_ram_1r1w.v" -match "*rd_row_data*"

// Link control takes the receive checker's whole signal set, but a normal
// flit never moves the link state, so rc_normal_valid is not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnk/pal_lnk.v" -match "*rc_normal_valid*"

// The flit link encoder sequences a flit's beats by itself from the take, so
// the sources' beat valid and index are read only by its bound checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/flink/enc/pal_fl_enc.v" -match "*_beat_valid*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/flink/enc/pal_fl_enc.v" -match "*_beat_idx*"

// Link control reads only the sender-active bit of an INIT_ACK's SEQ field,
// bit 0. The other bits are zero by the flit format and are not judged.
lint_off -rule UNUSEDSIGNAL -file "*rtl/flink/lnk/pal_fl_lnk.v" -match "*fd_rx_seq*"

// The flit link's state leaves link control for the top's bound checker and
// the testbench; the other units need only fk_active.
lint_off -rule UNUSEDSIGNAL -file "*rtl/flink/top/pal_flink.v" -match "*fk_state*"

// Walker reads never leave the buffer, so the queue manager sees only port
// reads and never reads the WALK bit of their tags.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tm/qm/pal_tm_qm.v" -match "*tb_rd*_tag*"

// A cut cannot wait, so the walker never reads its chain FIFO's ready. The
// walker's bound checker asserts that the FIFO never overflows.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tm/buf/pal_tm_buf_walk.v" -match "*chain_ready*"

// The dynamic threshold rounds down, so admission drops the six bits of the
// scaled free pool below ALPHA = 1.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tm/adm/pal_tm_adm.v" -match "*scaled*"

// The scheduler knows each return's port from its own reads two cycles
// before, so the return valid and tag are read only by its bound checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tm/sch/pal_tm_sch.v" -match "*tb_rd*_tag*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tm/sch/pal_tm_sch.v" -match "*tb_rd*_valid*"

// The port outputs route reads by the port field of the tag alone.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tm/out/pal_tm_out.v" -match "*_tag*"
