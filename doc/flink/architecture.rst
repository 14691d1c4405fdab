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
     - tx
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
   * - ``fe_init_sent``, ``fe_init_ack_sent``
     - lnk
     - 1 each
     - Pulse: an INIT or INIT_ACK was bound into a header.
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
       at 0 in the next cycle. The units report what they held on
       ``ft_buffered``, ``fr_unacked`` and ``fq_held`` in the cycle of
       the pulse.
   * - ``fk_linkup``
     - rpl, rx
     - 1
     - Pulse: the link came back up after a retrain. The replay controller
       goes back to the oldest unacked flit without counting it, and the
       receive sequencer empties its NAK queue.
   * - ``fk_retrain_start``
     - rpl
     - 1
     - Pulse: a retrain was requested. The failed-replay count is cleared.
   * - ``fk_send_init``, ``fk_send_init_ack``
     - enc
     - 1 each
     - Send an INIT or INIT_ACK at the next boundary. Held until the
       matching ``fe_*_sent`` pulse.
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
