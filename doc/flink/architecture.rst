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
   * - ``fr_ev_snak_rcvd``, ``fr_ev_gnak_rcvd``, ``fr_ev_replayed``,
       ``fr_ev_timer_rewind``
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
     - tx, rpl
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
   * - ``fe_ev_snak_sent``, ``fe_ev_gnak_sent``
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
       ``fr_unacked`` and ``fq_held`` in the cycle of the pulse.
   * - ``fk_linkup``
     - rpl, rx
     - 1
     - Pulse: the link came back up after a retrain. The replay controller
       goes back to the oldest unacked flit without counting it, and the
       receive sequencer empties its NAK queue.
   * - ``fk_retrain_start``
     - rpl
     - 1
     - Pulse: the link entered RETRAIN, on a request or on a fall of
       ``phy_link_up``. The failed-replay count is cleared.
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
     - ``fk_active``, ``fk_flush``, ``fk_linkup``, ``fk_retrain_start``,
       ``fk_replay_timer``, ``fk_retrain_thresh``, ``ft_new_seq``,
       ``ft_new_share``, ``ft_beat_valid``, ``ft_beat_idx``,
       ``ft_beat_seq``, ``ft_beat_data``, ``fe_new_take``,
       ``fe_rpl_take``, ``fd_rx_valid``, ``fd_rx_type``, ``fd_rx_ack``,
       ``fd_rx_nak``, ``fd_rx_nak_first``, ``fd_rx_nak_cnt``
     - ``fr_rpl_valid``, ``fr_rpl_seq``, ``fr_rpl_share``,
       ``fr_beat_valid``, ``fr_beat_idx``, ``fr_beat_data``,
       ``fr_unacked``, ``fr_oldest``, ``fr_next_tx``, ``fr_retrain_req``,
       ``fr_ack_progress``, ``fr_rewinds``, ``fr_ev_snak_rcvd``,
       ``fr_ev_gnak_rcvd``, ``fr_ev_replayed``, ``fr_ev_timer_rewind``
   * - ``pal_fl_enc``
     - ``fk_active``, ``fk_flush``, ``fk_send_init``,
       ``fk_send_init_ack``, ``fk_tag``, ``fk_echo``, ``fk_ack_bound``,
       ``fk_refresh``, ``ft_new_valid``, ``ft_new_seq``,
       ``ft_new_share``, ``ft_beat_valid``, ``ft_beat_idx``,
       ``ft_beat_data``, ``fr_rpl_valid``, ``fr_rpl_seq``,
       ``fr_rpl_share``, ``fr_beat_valid``, ``fr_beat_idx``,
       ``fr_beat_data``, ``fr_next_tx``, ``fq_ack``, ``fq_nak_valid``,
       ``fq_nak_kind``, ``fq_nak_first``, ``fq_nak_cnt``
     - ``phy_tx_valid``, ``phy_tx_flit_start``, ``phy_tx_data``,
       ``fe_new_take``, ``fe_rpl_take``, ``fe_nak_take``,
       ``fe_init_sent``, ``fe_init_ack_sent``, ``fe_ev_snak_sent``,
       ``fe_ev_gnak_sent``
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
       ``fd_rx_type``, ``fd_rx_seq``, ``fd_rx_tag``, ``fd_rx_echo``,
       ``fd_ev_corr_bytes``, ``fd_ev_corr_flit``, ``fd_ev_uncorr``,
       ``fd_ev_crc_err``, ``fd_ev_hdr_err``, ``fd_ev_cut``,
       ``fe_init_sent``, ``fe_init_ack_sent``, ``fe_ev_snak_sent``,
       ``fe_ev_gnak_sent``, ``ft_buffered``, ``ft_ev_framing``,
       ``fr_unacked``, ``fr_oldest``, ``fr_next_tx``, ``fr_retrain_req``,
       ``fr_ack_progress``, ``fr_rewinds``, ``fr_ev_snak_rcvd``,
       ``fr_ev_gnak_rcvd``, ``fr_ev_replayed``, ``fr_ev_timer_rewind``,
       ``fq_expected``, ``fq_deliver``, ``fq_held``, ``fq_ev_dup``
     - ``prdata``, ``pready``, ``pslverr``, ``irq``, ``phy_retrain_req``,
       ``fk_state``, ``fk_active``, ``fk_flush``, ``fk_linkup``,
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

Bit 0 of an INIT_ACK's SEQ field, the sender-active bit, is ``fk_active``
at the boundary. The contract has no separate signal for it. In INIT it is
0, and an INIT_ACK sent after entry to ACTIVE carries 1.

Two counters time the control flits. The ack count starts in the first
cycle in which ``fq_ack`` differs from the ack of the last data or control
flit bound, or a NAK waits. It runs until a data or control flit is bound,
even if the ack returns to the value sent. The idle count holds the cycles
since the last data or control flit was bound, and it is held at zero
outside ACTIVE and cleared by a flush. INIT and INIT_ACK restart neither
count. A control flit is due when a count plus two reaches its bound
(ACK_BOUND or REFRESH). With nothing else to send it is chosen two cycles
before the bound, and its first beat leaves at the bound. Note that a
boundary comes at the earliest four cycles after the previous one, so with
ACK_BOUND at 0 or REFRESH below 2 a control flit can leave up to six cycles
after the bound, not four.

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
Neither unit has been laid out.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 14 14

   * - Unit
     - Worst slack, layout estimate
     - Worst slack, before buffering
     - Cells
     - Registers
   * - ``pal_fl_enc``
     - 217 ps
     - 184 ps
     - 3,583
     - 1,027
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

The counters are 17 registers of 32 bits, each with its own adder. The
flush's lost counts are added in the cycle of ``fk_flush`` from
``fr_unacked`` plus ``ft_buffered`` and from ``fq_held``, and RETRAIN in
the cycle of ``fk_retrain_start``. ``irq`` is registered from the next
values of IRQ_STATUS and IRQ_ENABLE.

The bound checker (``dv/flink/checkers/pal_fl_lnk_chk.sv``) asserts the
APB ready rule, the legal state transitions, entry to ACTIVE only on an
INIT_ACK echoing the own tag, a flush only on a re-init or a new peer
session, the retrain handshake order and the request rules above. The
unit test ``flunit-lnk`` drives the unit through its ports against a
model of these rules and a peer model on a channel with delay.
