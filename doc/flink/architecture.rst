Flit link architecture
======================

The flit link (top ``pal_flink``) is a flit-mode link layer for package
reaches longer than the bridge's. Every flit carries a Reed-Solomon code
that corrects one bad byte in each of four interleaves, so most bit errors
are corrected in place. A flit that still fails is replayed alone, while
the receiver holds the flits behind it and delivers them in order once the
hole is filled. The block runs on one 400 MHz clock shared with the PHY's
parallel interface and has one active-low asynchronous reset.

The rules seen at the ports are in the flit link's interface
specification (``doc/flink/interface.rst``). This document describes how
the block is built.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 16 8 54

   * - Unit
     - Module
     - Prefix
     - Job
   * - Transmit interface
     - ``pal_fl_tx``
     - ``ft_``
     - Upper-layer AXI4-Stream slave, framing by beat count, window
       reservation, two-flit input buffer, numbering, the payload's share of
       CRC and parity.
   * - Replay controller
     - ``pal_fl_rpl``
     - ``fr_``
     - Replay buffer, ack processing, selective replay queue, go-back
       rewind, replay timer, failed-replay count, lost-flit count on a
       flush.
   * - Encoder
     - ``pal_fl_enc``
     - ``fe_``
     - Flit choice at each boundary, header bind, the header's share of CRC
       and parity, PHY transmit beats, ack bound and refresh timers.
   * - Decoder
     - ``pal_fl_dec``
     - ``fd_``
     - PHY receive framing, syndromes, error location and correction, CRC
       check of the corrected flit, header checks.
   * - Receive sequencer
     - ``pal_fl_rx``
     - ``fq_``
     - Sequence classification, received bitmap, missing ranges, NAK queue
       and hole timer, receive buffer, in-order delivery, ack.
   * - Link control and registers
     - ``pal_fl_lnk``
     - ``fk_``
     - Link states, INIT handshake, retrain handshake, flush, APB
       registers, counters, interrupt.

The common blocks of the bridge (CRC-32 slices, FIFO, skid buffer,
find-first-set, RAM wrappers) are used as they are. Sizes, flit fields and
the register map are in ``rtl/flink/include``.

Signals between units
---------------------

Every signal below is driven from a flip-flop of its source unit, or from
a RAM's registered output, unless the table says otherwise. Sequence
numbers are ``PAL_FL_SEQ_W`` bits and wrap. A pulse is high for one cycle.

Transmit interface
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 60

   * - Signal
     - To
     - Width
     - Meaning
   * - ``ft_new_valid``
     - enc
     - 1
     - The head of the input buffer holds a whole, numbered flit.
   * - ``ft_new_seq``
     - enc, rpl
     - 10
     - Its sequence number.
   * - ``ft_new_share``
     - enc, rpl
     - 96
     - Its payload share: the zlib CRC register after bytes 0 to 235
       (preset, no final inversion) in bits 31:0, and the RS parity of
       bytes 0 to 235 alone, laid out as flit bytes 248 to 255, in bits
       95:32.
   * - ``ft_beat_valid``
     - enc, rpl
     - 1
     - A beat of the flit taken by ``fe_new_take``. Beats 0 to 3 come on
       the four cycles after the take.
   * - ``ft_beat_idx``
     - enc, rpl
     - 2
     - Beat number.
   * - ``ft_beat_seq``
     - rpl
     - 10
     - Sequence number of the flit the beat belongs to.
   * - ``ft_beat_data``
     - enc, rpl
     - 512
     - Beat data. Bytes 236 to 255 of beat 3 are zero.
   * - ``ft_buffered``
     - lnk
     - 2
     - Whole or partial flits accepted from the upper layer and not yet
       taken by the encoder. They are counted lost by a flush.
   * - ``ft_ev_framing``
     - lnk
     - 1
     - Pulse: a frame with an early TLAST or four beats without TLAST was
       discarded.

Replay controller
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 60

   * - Signal
     - To
     - Width
     - Meaning
   * - ``fr_rpl_valid``
     - enc
     - 1
     - A flit is due for replay. An ack or a go-back can move it to another
       flit, or drop it, without a take, so the encoder uses
       ``fr_rpl_seq`` and ``fr_rpl_share`` of the cycle of its take.
   * - ``fr_rpl_seq``
     - enc
     - 10
     - Its sequence number.
   * - ``fr_rpl_share``
     - enc
     - 96
     - Its payload share, as ``ft_new_share``.
   * - ``fr_beat_valid``, ``fr_beat_idx``, ``fr_beat_data``
     - enc
     - 1, 2, 512
     - Beats of the flit taken by ``fe_rpl_take``, on the four cycles after
       the take, as ``ft_beat_*``.
   * - ``fr_unacked``
     - tx, lnk
     - 8
     - Transmitted flits not yet acked (0 to 128).
   * - ``fr_oldest``
     - dec, lnk
     - 10
     - Oldest unacked sequence number (next expected ack plus one).
   * - ``fr_next_tx``
     - enc, dec, lnk
     - 10
     - One past the highest sequence number ever transmitted.
   * - ``fr_retrain_req``
     - lnk
     - 1
     - Pulse: the failed-replay count passed RETRAIN_THRESH.
   * - ``fr_ack_progress``
     - lnk
     - 1
     - Pulse: an ack released at least one flit.
   * - ``fr_rewinds``
     - lnk
     - 8
     - The failed-replay count, for STATUS.
   * - ``fr_ev_snak_rcvd``, ``fr_ev_gnak_rcvd``, ``fr_ev_timer_rewind``
     - lnk
     - 1 each
     - Counter events.

Encoder
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 60

   * - Signal
     - To
     - Width
     - Meaning
   * - ``fe_new_take``
     - tx, rpl, lnk
     - 1
     - Pulse at a flit boundary: the head flit of the input buffer is sent
       next. Combinational from the encoder's boundary state and
       ``ft_new_valid``.
   * - ``fe_rpl_take``
     - rpl
     - 1
     - Pulse at a flit boundary: the flit named by ``fr_rpl_seq`` is
       replayed next. Combinational, as ``fe_new_take``.
   * - ``fe_nak_take``
     - rx
     - 1
     - Pulse: the NAK presented by ``fq_nak_*`` was bound into a header.
       Combinational, as ``fe_new_take``, so it is high in the cycle in
       which that NAK is presented.
   * - ``fe_init_sent``, ``fe_init_ack_sent``
     - lnk
     - 1 each
     - Pulse: an INIT or INIT_ACK was bound into a header. Combinational,
       as ``fe_new_take``.
   * - ``fe_ev_snak_sent``, ``fe_ev_gnak_sent``, ``fe_ev_replayed``
     - lnk
     - 1 each
     - Counter events.

Decoder
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 60

   * - Signal
     - To
     - Width
     - Meaning
   * - ``fd_rx_valid``
     - rx, rpl, lnk
     - 1
     - Pulse: a flit passed every check. The fields below belong to it.
   * - ``fd_rx_type``, ``fd_rx_seq``, ``fd_rx_ack``
     - rx, rpl, lnk
     - 3, 10, 10
     - Header fields.
   * - ``fd_rx_nak``, ``fd_rx_nak_first``, ``fd_rx_nak_cnt``
     - rpl
     - 2, 10, 4
     - NAK kind, first sequence number and count.
   * - ``fd_rx_tag``, ``fd_rx_echo``
     - lnk
     - 10, 10
     - Session tag and echo.
   * - ``fd_beat_valid``, ``fd_beat_idx``, ``fd_beat_data``
     - rx
     - 1, 2, 512
     - The corrected beats of a passing data flit, on four consecutive
       cycles starting with ``fd_rx_valid``. Bytes 236 to 255 are zero.
   * - ``fd_ev_corr_bytes``
     - lnk
     - 3
     - Bytes corrected in a flit that reached the CRC check (0 to 4).
   * - ``fd_ev_corr_flit``, ``fd_ev_uncorr``, ``fd_ev_crc_err``,
       ``fd_ev_hdr_err``, ``fd_ev_cut``
     - lnk
     - 1 each
     - Counter events.

Receive sequencer
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 60

   * - Signal
     - To
     - Width
     - Meaning
   * - ``fq_ack``
     - enc
     - 10
     - The ack to send, E-1.
   * - ``fq_nak_valid``, ``fq_nak_kind``, ``fq_nak_first``, ``fq_nak_cnt``
     - enc
     - 1, 2, 10, 4
     - The next NAK to send, already trimmed against the E of ``fq_ack``,
       so the two always belong together.
   * - ``fq_expected``
     - dec, lnk
     - 10
     - E, for the decoder's range check and RX_SEQ.
   * - ``fq_deliver``
     - lnk
     - 10
     - D, for RX_SEQ.
   * - ``fq_held``
     - lnk
     - 9
     - Flits stored and not yet delivered. They are counted lost by a
       flush.
   * - ``fq_ev_dup``
     - lnk
     - 1
     - Counter event.

Link control
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 60

   * - Signal
     - To
     - Width
     - Meaning
   * - ``fk_state``
     - all
     - 3
     - Link state.
   * - ``fk_active``
     - all
     - 1
     - The state is ACTIVE.
   * - ``fk_flush``
     - all
     - 1
     - Pulse: flush. Every unit drops its flits and restarts its numbering
       at 0 in the next cycle, except that a flit already taken by the
       encoder still streams its beats and a flit in mid-delivery is
       completed. The units report what they held on ``ft_buffered``,
       ``fr_unacked`` and ``fq_held`` in the cycle of the pulse. Each
       unit reads its own copy on its input ``fk_flush``
       (``fk_flush_tx``, ``fk_flush_rpl``, ``fk_flush_enc`` and
       ``fk_flush_rx`` at the outputs of link control).
   * - ``fk_linkup``
     - rx
     - 1
     - Pulse: the link came back up after a retrain. The receive sequencer
       empties its NAK queue.
   * - ``fk_retrain_start``
     - rpl
     - 1
     - Pulse: the link entered RETRAIN, on a request or on a fall of
       ``phy_link_up``. The failed-replay count is cleared, and the replay
       controller goes back to the oldest unacked flit without counting
       it.
   * - ``fk_send_init``, ``fk_send_init_ack``
     - enc
     - 1 each
     - Send an INIT or INIT_ACK at the next boundary. Held until the
       matching ``fe_*_sent`` pulse, except that a request falls when
       the state leaves INIT and ACTIVE, when the peer tag becomes known
       (INIT), and for one cycle when ``fk_tag``, ``fk_echo`` or
       ``fk_active`` changes under it. Never both at once.
   * - ``fk_tag``, ``fk_echo``
     - enc
     - 10, 10
     - The local session tag and the peer tag to echo.
   * - ``fk_window``
     - tx
     - 8
     - WINDOW (1 to 128).
   * - ``fk_replay_timer``, ``fk_retrain_thresh``
     - rpl
     - 16, 8
     - REPLAY_TIMER and RETRAIN_THRESH.
   * - ``fk_nak_retry``
     - rx
     - 16
     - NAK_RETRY, the hole timer bound.
   * - ``fk_ack_bound``, ``fk_refresh``
     - enc
     - 16, 16
     - ACK_BOUND and REFRESH.

Transmit timing
---------------

The encoder decides at a flit boundary, cycle T, and raises one of
``fe_new_take`` or ``fe_rpl_take``, or binds a control, INIT or INIT_ACK
flit. The chosen source delivers beats 0 to 3 in cycles T+1 to T+4, and
the encoder registers them onto ``phy_tx_data`` in cycles T+2 to T+5, so a
flit leaves as four consecutive beats. Beats 0 to 2 pass unchanged. Beat 3
gets the header, the CRC and the parity. The payload's share of both is
known at T from ``ft_new_share`` or ``fr_rpl_share``, so the encoder has
cycles T+1 to T+4 to add the header's share. The next boundary is T+4 at
the earliest.

The replay buffer is four 256 x 256 single-port macros arranged as two
banks of two macros. Beats 0 and 2 of every flit are in bank 0 and beats 1
and 3 in bank 1, at row ``2 * (seq mod 128) + beat / 2``. A new flit's beat
is written in the cycle it appears on ``ft_beat_*`` (T+1 to T+4) and a
replayed flit's beat ``b`` is read in cycle T+b. Because boundaries are at
least four cycles apart, a read and a write never fall on one bank in the
same cycle. The payload shares are kept beside the banks in a 128-entry
register file through ``pal_ram_1r1w``, so the share of the next flit to
replay is ready before its boundary.

The replay controller chooses in every cycle the flit it presents next and
reads its share. ``fe_rpl_take`` comes late in the cycle from the
encoder's boundary logic, so the next go-back pointer and the next
presented flit are formed both for a cycle with a take and for one
without, from registers and the registered ack, and the take only selects
between them. With the take at the front of that logic, the path to
``fr_rpl_seq`` did not meet the clock in synthesis of the whole block. The
end of the head range is kept in a register beside its first number and
count, because a trim moves only the first number, and the test of whether
an ack passes the range then needs no trim.

The go-back that follows a retrain starts with ``fk_retrain_start``, not at
link-up. Nothing is taken and no ack is used while the link is not ACTIVE,
so the oldest unacked flit stays presented through the training and the
encoder binds it at the first boundary in ACTIVE, ahead of a new flit that
waits in the input buffer. Starting the go-back at link-up instead would
present the flit one cycle too late for that boundary.

Synthesis of the unit alone (``make flsynth-rpl``) meets 400 MHz at the
ASAP7 slow corner with the bridge's constraints. The unit has not been
laid out.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 14 14

   * - Unit
     - Worst slack, layout estimate
     - Worst slack, before buffering
     - Cells
     - Registers
   * - ``pal_fl_rpl``
     - 392 ps
     - 113 ps
     - 2,166
     - 272

Unit ports
----------

Each unit has ``clk`` and ``rst_n`` and the ports below, named as in the
tables above and at the block's ports.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Unit
     - Inputs
     - Outputs
   * - ``pal_fl_tx``
     - ``s_axis_tvalid``, ``s_axis_tdata``, ``s_axis_tlast``,
       ``fk_active``, ``fk_flush``, ``fk_window``, ``fr_unacked``,
       ``fe_new_take``
     - ``s_axis_tready``, ``ft_new_valid``, ``ft_new_seq``,
       ``ft_new_share``, ``ft_beat_valid``, ``ft_beat_idx``,
       ``ft_beat_seq``, ``ft_beat_data``, ``ft_buffered``,
       ``ft_ev_framing``
   * - ``pal_fl_rpl``
     - ``fk_active``, ``fk_flush``, ``fk_retrain_start``,
       ``fk_replay_timer``, ``fk_retrain_thresh``, ``ft_new_seq``,
       ``ft_new_share``, ``ft_beat_valid``, ``ft_beat_idx``,
       ``ft_beat_seq``, ``ft_beat_data``, ``fe_new_take``,
       ``fe_rpl_take``, ``fd_rx_valid``, ``fd_rx_type``, ``fd_rx_ack``,
       ``fd_rx_nak``, ``fd_rx_nak_first``, ``fd_rx_nak_cnt``
     - ``fr_rpl_valid``, ``fr_rpl_seq``, ``fr_rpl_share``,
       ``fr_beat_valid``, ``fr_beat_idx``, ``fr_beat_data``,
       ``fr_unacked``, ``fr_oldest``, ``fr_next_tx``, ``fr_retrain_req``,
       ``fr_ack_progress``, ``fr_rewinds``, ``fr_ev_snak_rcvd``,
       ``fr_ev_gnak_rcvd``, ``fr_ev_timer_rewind``
   * - ``pal_fl_enc``
     - ``fk_active``, ``fk_flush``, ``fk_send_init``,
       ``fk_send_init_ack``, ``fk_tag``, ``fk_echo``, ``fk_ack_bound``,
       ``fk_refresh``, ``ft_new_valid``, ``ft_new_seq``,
       ``ft_new_share``, ``ft_beat_valid``, ``ft_beat_idx``,
       ``ft_beat_data``, ``fr_rpl_valid``, ``fr_rpl_seq``,
       ``fr_rpl_share``, ``fr_beat_valid``, ``fr_beat_idx``,
       ``fr_beat_data``, ``fr_next_tx``, ``fq_ack``, ``fq_nak_valid``,
       ``fq_nak_kind``, ``fq_nak_first``, ``fq_nak_cnt``, ``phy_link_up``
     - ``phy_tx_valid``, ``phy_tx_flit_start``, ``phy_tx_data``,
       ``fe_new_take``, ``fe_rpl_take``, ``fe_nak_take``,
       ``fe_init_sent``, ``fe_init_ack_sent``, ``fe_ev_snak_sent``,
       ``fe_ev_gnak_sent``, ``fe_ev_replayed``
   * - ``pal_fl_dec``
     - ``phy_rx_valid``, ``phy_rx_flit_start``, ``phy_rx_data``,
       ``phy_link_up``, ``fr_oldest``, ``fr_next_tx``, ``fq_expected``
     - ``fd_rx_valid``, ``fd_rx_type``, ``fd_rx_seq``, ``fd_rx_ack``,
       ``fd_rx_nak``, ``fd_rx_nak_first``, ``fd_rx_nak_cnt``,
       ``fd_rx_tag``, ``fd_rx_echo``, ``fd_beat_valid``, ``fd_beat_idx``,
       ``fd_beat_data``, ``fd_ev_corr_bytes``, ``fd_ev_corr_flit``,
       ``fd_ev_uncorr``, ``fd_ev_crc_err``, ``fd_ev_hdr_err``,
       ``fd_ev_cut``
   * - ``pal_fl_rx``
     - ``fk_active``, ``fk_flush``, ``fk_linkup``, ``fk_nak_retry``,
       ``fd_rx_valid``, ``fd_rx_type``, ``fd_rx_seq``, ``fd_beat_valid``,
       ``fd_beat_idx``, ``fd_beat_data``, ``fe_nak_take``
     - ``m_axis_tvalid``, ``m_axis_tdata``, ``m_axis_tlast``, ``fq_ack``,
       ``fq_nak_valid``, ``fq_nak_kind``, ``fq_nak_first``,
       ``fq_nak_cnt``, ``fq_expected``, ``fq_deliver``, ``fq_held``,
       ``fq_ev_dup``
   * - ``pal_fl_lnk``
     - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``,
       ``phy_link_up``, ``phy_retrain_ack``, ``fd_rx_valid``,
       ``fd_rx_type``, ``fd_rx_seq``, ``fd_rx_ack``, ``fd_rx_tag``,
       ``fd_rx_echo``,
       ``fd_ev_corr_bytes``, ``fd_ev_corr_flit``, ``fd_ev_uncorr``,
       ``fd_ev_crc_err``, ``fd_ev_hdr_err``, ``fd_ev_cut``,
       ``fe_new_take``, ``fe_init_sent``, ``fe_init_ack_sent``,
       ``fe_ev_snak_sent``, ``fe_ev_gnak_sent``, ``fe_ev_replayed``,
       ``ft_buffered``,
       ``ft_ev_framing``, ``fr_unacked``, ``fr_oldest``, ``fr_next_tx``,
       ``fr_retrain_req``, ``fr_ack_progress``, ``fr_rewinds``,
       ``fr_ev_snak_rcvd``, ``fr_ev_gnak_rcvd``, ``fr_ev_timer_rewind``,
       ``fq_expected``, ``fq_deliver``, ``fq_held``, ``fq_ev_dup``
     - ``prdata``, ``pready``, ``pslverr``, ``irq``, ``phy_retrain_req``,
       ``fk_state``, ``fk_active``, ``fk_flush_tx``, ``fk_flush_rpl``,
       ``fk_flush_enc``, ``fk_flush_rx``, ``fk_linkup``,
       ``fk_retrain_start``, ``fk_send_init``, ``fk_send_init_ack``,
       ``fk_tag``, ``fk_echo``, ``fk_window``, ``fk_replay_timer``,
       ``fk_retrain_thresh``, ``fk_nak_retry``, ``fk_ack_bound``,
       ``fk_refresh``

Receive timing
--------------

The decoder raises ``fd_rx_valid`` five cycles after the last beat of a
flit arrives (syndromes, then two cycles of location and correction, then
two of CRC and header checks), and a passing data flit's beats follow on
``fd_beat_*`` from that cycle. The receive buffer is eight 256 x 256
single-port macros arranged as four banks of two, one bank for each beat,
at row ``seq mod 256``. An in-order flit that finds nothing waiting for
delivery bypasses the buffer, so its first beat leaves on ``m_axis`` two
cycles after ``fd_rx_valid``.

Encoder pipeline
----------------

The encoder chooses a flit at each boundary, binds its header, and
registers the four beats of the chosen source onto ``phy_tx_data``. A
boundary is open when no flit is in progress, and in the cycle in which
the last source beat of the flit in progress arrives, so flits leave back
to back. The choice follows the priority of the interface specification.
When link control asks for INIT and INIT_ACK at once, INIT_ACK goes first.
``fe_new_take`` and ``fe_rpl_take`` are formed from the encoder's boundary
state and from ``fk_*``, ``ft_new_valid`` and ``fr_rpl_valid``, which are
all registers. No flit is chosen in a cycle with ``fk_flush`` high.

A chosen flit always leaves whole, even across a flush or a fall of
``fk_active``. The encoder counts the beats itself and does not wait on
``ft_beat_valid`` or ``fr_beat_valid``, so a source must deliver the beats
of a taken flit on the four cycles after the take, whatever happens in
between. The encoder's bound checker asserts this.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Step
   * - T
     - Choice and header bind. The payload share of the chosen flit is
       registered, or for a control, INIT or INIT_ACK flit the share of an
       all-zero payload (a constant).
   * - T+1
     - The header's share of the CRC. An 8-byte CRC slice continues the
       share's CRC register over the header, and the result is inverted.
   * - T+2
     - The header's and CRC's share of the parity. Each of bytes 236 to
       247 is multiplied by two constants of its interleave (the
       coefficients of x^e mod g(x), for e from 4 down to 2) and added to
       the share's parity bytes.
   * - T+1 to T+4
     - Source beats are registered onto ``phy_tx_data``. Beat 3 takes the
       header, CRC and parity in bits 511:352.
   * - T+2 to T+5
     - The four beats on the PHY, with ``phy_tx_flit_start`` on the first.

``fe_nak_take``, ``fe_init_sent`` and ``fe_init_ack_sent`` are high in
cycle T itself, like the takes, so the receive sequencer removes exactly
the NAK it presented in that cycle. A registered pulse would name the NAK
of the cycle before, and a NAK queue that changed its head in between
would drop an unsent NAK. ``fe_ev_snak_sent`` and ``fe_ev_gnak_sent`` are
registered and high in cycle T+1.

``fe_ev_replayed`` is high in cycle T+2, with the first beat of a data flit
whose number has left before. The encoder keeps one past the highest
number that has left since reset or the last flush, and a data flit whose
number equals it advances it instead of counting. The count follows the
PHY rather than the bind, so a muted flit (below) is counted only when it
leaves.

The encoder mutes a flit whose first beat would leave just after the link
fell. When ``phy_link_up`` is low in cycle T or T+1, the flit still runs
its four cycles, so the sources stream their beats and the next boundary
comes no earlier, but ``phy_tx_valid`` and ``phy_tx_flit_start`` stay low.
Link control sees the fall only at the end of the cycle in which
``phy_link_up`` is low, so the encoder can bind a flit in that cycle and
in the one before. After a drop of one or two cycles either flit would
otherwise leave whole, after link-up and ahead of the go-back that
already holds it. The mute takes ``phy_link_up`` and its registered copy
from the block's input straight into the register of ``phy_tx_valid``,
which is a short path.

Bit 0 of an INIT_ACK's SEQ field, the sender-active bit, is ``fk_active``
at the boundary. The contract has no separate signal for it. In INIT it is
0, and an INIT_ACK sent after entry to ACTIVE carries 1.

Two counters time the control flits. The ack count starts in the first
cycle in which ``fq_ack`` differs from the ack last sent, or a NAK waits
in ACTIVE. It runs until a data or control flit is bound whose first beat
then leaves, even if the ack returns to the value sent. The encoder knows
that only in cycle T+1, when the mute is decided, so the ack last sent
takes the flit's ack and the ack count restarts in that cycle. A muted
flit changes neither, and the ack it was bound with stays pending. Outside
ACTIVE the ack count runs only while ``fq_ack`` differs from the ack last
sent, so an ack that waited ACK_BOUND through a retrain is due at the
first boundary in ACTIVE. The idle count holds the cycles since the last
data or control flit was bound, and it is held at zero outside ACTIVE and
cleared by a flush. INIT and INIT_ACK restart neither count. A control
flit is due when a count plus two reaches its bound (ACK_BOUND or
REFRESH). With nothing else to send it is chosen two cycles before the
bound, and its first beat leaves at the bound. Note that a boundary comes
at the earliest four cycles after the previous one, so with ACK_BOUND at 0
or REFRESH below 2 a control flit can leave up to six cycles after the
bound, not four.

Decoder pipeline
----------------

The decoder frames received beats as the bridge's receive checker does,
and it checks a whole flit in a pipeline of five cycles. Cycle L below is
the one whose closing edge samples a flit's last beat.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Step
   * - A to L
     - Framing. Each beat adds its 16 symbols of each interleave to the
       running syndromes (S1 by Horner's rule, a multiply by alpha^16 per
       beat) and to the running CRC of bytes 0 to 243, and is written into
       one of two flit slots.
   * - L+1
     - Location. S0 times each of the 64 powers of alpha is compared with
       S1 in each interleave. The matches and S0 are stored with the
       flit's slot.
   * - L+2
     - Correction of the checked bytes. Each interleave is judged clean,
       corrected or uncorrectable. The error pattern of bytes 0 to 247 is
       formed from the matches and S0, its share of the CRC is computed
       a beat at a time, and the header and CRC field are corrected.
   * - L+3
     - CRC check. The beat shares are moved past the bytes that follow
       them by zero-byte CRC shifts and added to the received CRC
       register. The fixed header fields are judged.
   * - L+4
     - Range checks against ``fr_oldest``, ``fr_next_tx`` and
       ``fq_expected`` of this cycle, and the outcome. Beat 0 of the flit
       is read from its slot.
   * - L+5
     - ``fd_rx_valid`` or one of ``fd_ev_uncorr``, ``fd_ev_crc_err`` and
       ``fd_ev_hdr_err``. A passing data flit's corrected beats follow on
       ``fd_beat_*`` in cycles L+5 to L+8.

The CRC is linear, so the CRC register of the corrected flit equals the
register of the received flit XOR the register of the error pattern
started from zero. The decoder uses this. The received CRC is formed
a beat at a time as the beats arrive, and only the error pattern's share
is computed after location, from registers of the matches and S0. A full
CRC of the corrected flit is never formed, and the flit store is not on
the check path.

The flit store holds two whole flits in registers (4,096 bits). A slot is
written as its beats arrive and read at delivery, where each beat is
corrected on its way to ``fd_beat_data`` and bytes 236 to 255 are zeroed.
Flits arrive four cycles apart at the least, so a slot is rewritten no
earlier than the cycle after its last read.

``fd_ev_corr_bytes`` and ``fd_ev_corr_flit`` are given in cycle L+5 for
every flit that is not uncorrectable, that is every flit that reached the
CRC check, whether it then passes or fails the CRC or the header checks.
``fd_ev_cut`` is high in the cycle after the one in which the missing or
cutting beat was seen. At the first edge after reset no beat is taken.

Synthesis of each unit alone meets 400 MHz at the ASAP7 slow corner with
the bridge's constraints (``make flsynth-enc`` and ``make flsynth-dec``).
The encoder's worst path before buffering starts at the ACK_BOUND input,
which the constraints give a fifth of the period outside the unit, and
runs through the control flit timer's compare and the boundary choice to
the ``fe_nak_take`` output, which has the same budget. In the whole block
ACK_BOUND comes from a register and the encoder keeps over 900 ps (Flit
link synthesis).

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 14 14

   * - Unit
     - Worst slack, layout estimate
     - Worst slack, before buffering
     - Cells
     - Registers
   * - ``pal_fl_enc``
     - 136 ps
     - 180.8 ps
     - 3,677
     - 1,042
   * - ``pal_fl_dec``
     - 312 ps
     - 451 ps
     - 48,128
     - 6,163

The units' bound checkers (``dv/flink/checkers``) assert the PHY and
source beat sequences, the boundary rules and priority, the outcome of
every whole flit five cycles after its last beat, that no uncorrectable
flit passes (judged by the checker's own syndromes) and the delivery of
passing data flits. The test ``enc_loop`` sends the encoder's flits
through a channel that corrupts them into the decoder and checks both
against its own Reed-Solomon and CRC model.

Receive sequencer
-----------------

``pal_fl_rx`` is built from three modules: ``pal_fl_rx`` itself holds E,
D, H, the bitmap and the held count, ``pal_fl_rx_buf`` holds the four
banks, the write schedule and the delivery path, and ``pal_fl_rx_nakq``
holds the NAK queue, the hole timer and the registers behind ``fq_ack``
and ``fq_nak_*``. The unit takes the sequence width, the window, the NAK
limits and the beat width as parameters, so the proofs can run it at 4-bit
sequence numbers and a window of 4.

Classification
~~~~~~~~~~~~~~

A flit is classified in the cycle of ``fd_rx_valid`` (cycle V) from the
registered E, H and bitmap, and E, H, the bitmap, the held count and the
NAK queue take the result at the end of that cycle. The read and the write
of E, H and the bitmap therefore fall in one cycle, and because flits are
at least four cycles apart, every flit sees the state left by the one
before it. No hazard or bypass of that state is needed.

E moves by at most one in a cycle, in one of two ways. An in-order flit
(S equal to E, bit clear) moves E at once while E-D is below the window,
and its bit is never set. Otherwise E steps over a set bit and clears it.
The two cannot meet in one cycle, because a set bit at E makes an arriving
flit numbered E a duplicate. The first way saves a cycle of ack latency
and lets the bypass decide in cycle V.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Event for a data flit with ``fd_rx_valid`` in cycle V
   * - V
     - Classification. Bypass or store decided. A newly missing run is
       found and registered.
   * - V+1
     - E, H, the bitmap and ``fq_held`` show the flit. ``fq_ev_dup`` is
       high for a duplicate. Beat 0 is written, unless the flit bypasses.
       The missing run is queued, or a go-back armed.
   * - V+2
     - ``fq_ack`` reflects the E of cycle V+1, and ``fq_nak_*`` shows a
       go-back armed in V+1. A bypassed flit's beat 0 is on ``m_axis`` and
       D has stepped past it.
   * - V+3
     - ``fq_nak_*`` shows the missing run, if the queue held nothing ahead
       of it.
   * - V+2 to V+5
     - A bypassed flit's beats 0 to 3 are on ``m_axis``.

The bypass is taken by an in-order flit when D equals E and the last
delivery started at least four cycles earlier. Its first beat leaves two
cycles after ``fd_rx_valid``, as ``make flunit-rx`` measures on every such
flit. With the decoder's five cycles, the first delivered beat comes seven
cycles after the last PHY beat, against a target of 12. The full path
through the decoder has not been measured here.

Buffer schedule
~~~~~~~~~~~~~~~

Each bank is one ``pal_ram_sp`` of 256 x 512 bits, which maps to two
macros side by side. Beat ``b`` of flit ``S`` is kept in bank ``b`` at row
``S mod 256``. A bank does one read or one write in a cycle, and the
schedule below keeps every access on its own bank and cycle, so neither
the decoder side nor a delivery ever waits for a port.

* A stored flit with ``fd_rx_valid`` in cycle V writes beat ``b`` in cycle
  V+1+b, from a register stage behind ``fd_beat_*``.
* A delivery started in cycle R reads beat ``b`` in cycle R+b, and the beat
  reaches ``m_axis`` in cycle R+2+b, through the bank's output register and
  the output register. Deliveries start at least four cycles apart, so a
  new one may begin in the cycle after the previous one's last beat.
* A read and a write can meet only when R equals V+1, on bank 0. The read
  then keeps the port, and every write of that flit moves one cycle later,
  to V+2+b, from a second register stage. These writes fall between the
  read's own (R+b) and those of the next delivery (R+4+b at the earliest),
  and they never meet the next flit's writes, which start at V+5 at the
  earliest on bank 0 while the moved writes end at V+5 on bank 3.
* A flit is never read before its own beat 0 is written. The one case that
  could, a flit whose beat 0 is written in cycle R and which is the next to
  deliver, starts its delivery in cycle R+1. That flit waits one cycle for
  its own data, not for a port.

Row ``S mod 256`` is free when S is written, because every live flit lies
from D - 1 (still being read) to E + 127, and E-D never exceeds 128. The
one number that shares a row with D - 1 is accepted no earlier than the
cycle after D steps past that flit, so each of its writes comes at least
four cycles after the read of the same bank.

Delivery and flush
~~~~~~~~~~~~~~~~~~

D steps when a flit's first beat leaves on ``m_axis``. A second counter
(the fetch number) steps when a delivery starts, two cycles earlier, and
names the row to read. ``fq_held`` counts flits accepted and not yet past
D, so it equals E-D plus the set bits of the bitmap.

In the cycle of ``fk_flush`` no flit is classified and no delivery starts.
A flit whose first beat is on ``m_axis`` in the flush cycle, or earlier, is
delivered whole. A flit whose delivery started in the cycle before the
flush has its first beat in the output stage, and it is dropped there,
before any of its beats leaves. It is still in ``fq_held`` in the flush
cycle, so link control counts it lost. Writes of flits classified before
the flush still finish, on rows that are then free. From the next cycle E,
D, H and the fetch number are 0, the bitmap and the NAK queue are empty,
any go-back is disarmed and ``fq_ack`` is 1,023.

NAK queue and hole timer
~~~~~~~~~~~~~~~~~~~~~~~~

The queue holds 8 ranges as first number and one past the last. A range
is marked dead in the cycle E reaches its end, so a range that E has
passed is recognised however long it waits. In every cycle the head
(after any take in that cycle) is trimmed against E, and the trimmed range
is registered onto ``fq_nak_*`` together with E - 1 onto ``fq_ack``, so the
two always come from the same E. A dead head is dropped instead and the
next one is presented a cycle later. ``fe_nak_take`` pops the presented
range, or disarms a presented go-back. The queue is emptied with
``fk_linkup``, and no range is presented and a go-back is disarmed in
every cycle outside ACTIVE and with ``fk_linkup``, so no NAK from before a
retrain is bound into the first flit after link-up.

A run longer than 15 numbers, or a push that finds 8 ranges queued after
this cycle's pops, empties the queue and arms a go-back, presented with
NAK_FIRST = E and NAK_CNT = 0. While it is armed, new ranges are not
queued. An armed go-back that has not been taken when E reaches H is
disarmed and never presented again.

The hole timer runs in ACTIVE while E is missing and below H, and
restarts when E moves, when it fires and outside ACTIVE. When it fires, it
queues the run from E up to the first held flit, or up to H when no flit
is held, under the same rules as a missing run, so a run longer than 15
arms a go-back. The first held flit is found with two ``pal_ffs`` trees
over the bitmap, one over the bits above E's bit and one over all of them
for the wrap. The search is registered, and the queue uses it in the next
cycle only if E, H and the bitmap have not changed in between. The
timer's range goes only into an empty queue with no go-back armed, in the
cycle after the fire, or one cycle later when a flit classified in the
cycle of the fire changed E, H or the bitmap. It is given up when the
queue holds a range, or when E has moved or the hole has closed by then.

Timing
~~~~~~

The hole timer's search and the NAK queue's push are a cycle apart. The
search runs from E through both find-first-set trees, and with the push
behind it in one cycle the path to the queue entries did not meet the
clock. The missing run of a classified flit is registered as well, which
keeps the subtraction from ``fd_rx_seq`` off the push.

The encoder decodes ``fe_nak_take`` late in the cycle, so no arithmetic
follows the take. The head is trimmed from registers alone, and a take
presents the range behind it as it was queued. That range starts at or
above the end of the taken one, which E had not reached in the cycle
before, so it needs no trim. Should it ever lie partly below E, it is not
presented in that cycle and is trimmed as the head in the next. The
bypass takes a flit numbered E as fresh when E's own bit is clear, which
keeps the bitmap read at S and the offset subtraction off the path to the
banks.

Synthesis of the unit alone (``make flsynth-rx``) meets 400 MHz at the
ASAP7 slow corner with the bridge's constraints. The unit has not been
laid out.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 14 14

   * - Unit
     - Worst slack, layout estimate
     - Worst slack, before buffering
     - Cells
     - Registers
   * - ``pal_fl_rx``
     - 505 ps
     - 276 ps
     - 11,028
     - 2,014

Protocol model findings
~~~~~~~~~~~~~~~~~~~~~~~

The findings of the flit link protocol models (Findings, and Decisions in
the models) reached this unit after its first RTL. The unit follows them
as below. Where its pipeline differs from the receive pipeline model's,
the difference is a decision of this design.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Finding
     - In this unit
   * - M3
     - An armed go-back is dropped unsent once E reaches H, and it names E
       as its first number.
   * - M4
     - The hole timer runs while E is missing below H, whether or not a
       later flit is held, and its range ends at the first held flit or
       at H.
   * - P1
     - An in-order flit moves E in its classification cycle and never sets
       its bit, so D never passes E.
   * - P2
     - The model lets a delivery start slip a cycle behind an arriving
       flit. This unit keeps the delivery and moves the flit's writes a
       cycle later instead (Buffer schedule), so neither side waits. Its
       writes start a cycle after ``fd_rx_valid``, so the cycle in which
       they can meet a read is V+1, not V.
   * - P3
     - The bypass is taken only when the last delivery started four or
       more cycles before.
   * - Decisions
     - The hole timer queues only into an empty queue. A take pops before
       the pushes of its cycle. One dead head is dropped a cycle. A
       bypassed flit is not written to the buffer. A go-back carries
       NAK_CNT = 0, as the specification says, where the model uses 1. A
       missing run enters the queue at the end of V+1, a cycle after the
       model's, and the hole timer's range waits in the cycle after a
       classification rather than in it (Timing).

Verification of the sequencer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit testbench (``make flunit-rx``) drives the decoder side from a
model of the peer sender, with its replay timer, and a lossy channel in
both directions, and takes NAKs through a model encoder at random
boundaries. It checks every delivered flit against a model of the receive
rules of the interface specification, and it measures the bypass latency.
``make flunit-rx_small`` runs the same testbench at 6-bit sequence numbers
and a window of 8. Each runs on eight fixed seeds, and under ``make test``
and ``make flink-test`` from a random register and memory state. The bound checker
``dv/flink/checkers/pal_fl_rx_chk.sv`` carries the properties of the proofs
as concurrent assertions, and both testbenches run with it.

The proofs in ``formal/fl_rx`` (``make formal``) run the unit at 4-bit
sequence numbers.

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Task
     - Properties
     - Kind
   * - ``control``
     - E never passes a number that did not arrive. E-D never exceeds the
       window. A presented NAK names only numbers above the ack beside it.
     - Unbounded (PDR), window 4
   * - ``order``
     - Delivered flits come in order, each once, with the beats they
       arrived with, four beats on consecutive cycles.
     - Bounded, depth 28, window 2
   * - ``ownership``
     - No buffer write lands on an entry that is held, waiting for
       delivery or being read.
     - Bounded, depth 22, window 2
   * - ``span``
     - E-D reaches the window.
     - Cover, reached at step 19, window 4

With flits at most one in four cycles, E-D stays below the window at full
size. E gains on D only while it steps over held flits, at most 127 of
them at one per cycle, while D steps once every four cycles, so the
testbench reaches 116 of 128. At a window of 4 the ``span`` cover reaches
E-D at the window, but a cover of E held there with its next flit already
in found no trace through step 58, which agrees with the protocol
model's invariant that the hold never engages. The hold is kept because the
overwrite argument above relies on it, and no test exercises it.

Link control
------------

Link control is ``pal_fl_lnk`` (states, tags, retrain) with the register
block ``pal_fl_lnk_regs`` (APB, settings, counters, interrupt) below it.
Every output is a register, except ``fk_tag`` and ``fk_echo``, which are
the tag registers themselves, and ``prdata`` and ``pslverr``, which are
captured in the APB setup cycle. The next state is formed in one cycle
from the received INIT or INIT_ACK, ``phy_link_up``, ``fr_retrain_req``
and the APB write strobe of CTRL, so a CTRL write moves the state at the
edge that ends its access phase.

The reset hold and the repeat window are down-counters of 256 cycles. The
window is loaded by a flush for a new peer session in ACTIVE and cleared
by every other flush and every entry to INIT. While it runs, an INIT with
the recorded peer tag is only answered.

The INIT and INIT_ACK requests follow an owed flag for each kind. A sent
pulse clears the flag only while the request is up and its content does
not change in that cycle, and a request whose content changes under it
falls for one cycle before it rises again. A request therefore never
rises in a cycle right after one in which the encoder could have bound it
with the old content, and a sent pulse always belongs to the content then
requested. This holds with the pulse in the bind cycle, as the encoder
gives it, and would hold with the pulse one cycle later. With the pulse in
the bind cycle, a repeat INIT received in the cycle of a bind is answered
once more, four or more cycles later, with the same content.

On a retrain the state becomes RETRAIN at once, which drops
``fk_active``, so the encoder binds no more flits. The last flit bound in
ACTIVE leaves the PHY by the fifth cycle in RETRAIN, and
``phy_retrain_req`` rises in the sixth. The retrain timer counts cycles in
RETRAIN from zero and fails the link when it reaches RETRAIN_TIMEOUT.

The replay controller reports ``fr_ack_progress`` two cycles after the
flit passes. An ack that passed in ACTIVE in the cycle a retrain starts,
or in the cycle before, must still clear STATUS.RETRAINS before the
retrain counts and before RETRAIN_LIMIT is judged. Link control therefore
compares ``fd_rx_ack`` with ``fr_oldest`` - 1 of a passing data or control
flit itself and keeps the result and the ack for one cycle.
``fr_unacked`` does not hold that ack yet, so flits count as left unacked
when ``fr_unacked`` is not zero and the ack is not ``fr_next_tx`` - 1.
A new flit taken in the cycle a retrain starts is unacked at the entry,
but ``fr_unacked`` and ``fr_next_tx`` show it only from the next cycle.
Link control therefore reads ``fe_new_take`` and counts a flit as left
unacked whenever it is high, also beside an ack of every earlier flit. In
link control the take feeds only the retrain count and the RETRAIN_LIMIT
check.
In the cycle of ``fk_flush`` nothing counts as unacked, because
``fr_unacked`` still holds the count from before the flush until the edge
that ends that cycle, and the encoder takes no flit in that cycle. A
retrain request from the replay controller in that cycle is dropped,
because the go-back that raised it fell in the cycle that decided the
flush, and the flush wins over a request of its own cycle. The retrain
start marks the report of an ack it has counted, and the marked report
neither clears the count nor counts as progress again.
A training of one cycle returns the block to ACTIVE before that report
arrives, so the mark, not the state, tells it apart.

The flush is held in five registers that load the same next-state value
in the same cycle: one for the register block and one for each unit that
reads it. One register would drive over 400 pins, most of them in the
receive sequencer, and its buffer tree put the lost-flit counters late.
The copies carry the ``keep`` attribute, because synthesis joins equal
registers otherwise.

The counters are 17 registers of 32 bits, each with its own adder. The
flush's lost counts are added in the cycle of ``fk_flush`` from
``fr_unacked`` plus ``ft_buffered`` and from ``fq_held``, and RETRAIN in
the cycle of ``fk_retrain_start``. ``irq`` is registered from the next
values of IRQ_STATUS and IRQ_ENABLE.

The bound checker (``dv/flink/checkers/pal_fl_lnk_chk.sv``) asserts the
APB ready rule, the legal state transitions, entry to ACTIVE only on an
INIT_ACK echoing the own tag, a flush only on a re-init or a new peer
session, flush copies equal to the flush in every cycle, the retrain
handshake order and the request rules above. The
unit test ``flunit-lnk`` drives the unit through its ports against a
model of these rules and a peer model on a channel with delay.
