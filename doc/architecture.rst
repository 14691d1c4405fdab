Architecture
============

Signals between units
---------------------

Every signal in the tables below is driven from a flip-flop in the unit that
owns its prefix, so no combinational path crosses a unit boundary. A pulse is
high for exactly one cycle. Per-class buses are flattened with class ``c`` at
bits ``[c*W +: W]``, and lists of cells put entry ``k`` at ``[k*W +: W]``.
Widths come from ``rtl/include/pal_params.vh``.

Link control (``pal_lnk``) to the other units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Signal
     - Meaning
   * - ``lk_state``
     - Link state (``PAL_LK_DOWN``, ``_INIT``, ``_ACTIVE``, ``_RETRAIN``,
       ``_FAILED``).
   * - ``lk_tx_en``
     - Data flits, new or replayed, may start. High in ACTIVE while
       ``phy_link_up`` is high, no flush is running and no retrain stop is
       pending. When it falls, the packer finishes the flit on the wire and
       starts no other data flit.
   * - ``lk_flush``
     - Pulse that starts a flush in every unit (peer INIT received while
       ACTIVE, software re-init, leaving FAILED).
   * - ``lk_retrain_start``
     - Pulse on entry to RETRAIN. The replay controller moves its replay
       pointer to the oldest unacked flit and presents that descriptor, so
       the packer can fetch its cells while the link is down.
   * - ``lk_relink``
     - Pulse when ``phy_link_up`` rises and the link returns to ACTIVE after
       a retrain. The receive checker clears its NAK-sent state.
   * - ``lk_ctrl_req``, ``lk_ctrl_subtype``, ``lk_ctrl_tag``,
       ``lk_ctrl_echo``, ``lk_ctrl_active``
     - Request for one INIT or INIT_ACK control flit, held until
       ``pk_ctrl_done``. It wins the next flit boundary over every other
       flit.
   * - ``lk_cfg_*``
     - Register values. ``lk_cfg_rx_alloc`` and ``lk_cfg_credit_limit`` are
       the copies sampled on entry to INIT; all others follow the registers.

Admission (``pal_adm``) and packer (``pal_pack``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Signal
     - Meaning
   * - ``adm_q_count[c]``
     - Cells in class ``c``'s head cache, 0 to 8.
   * - ``adm_q_cell[c][k]``, ``adm_q_eop[c][k]``
     - The first four head-cache entries of class ``c`` (cell number and
       end-of-packet bit), entry 0 oldest.
   * - ``pk_deq_valid``, ``pk_deq_class``, ``pk_deq_count``
     - Removes 1 to 4 cells from the head of a class. The count never
       exceeds ``adm_q_count`` of that cycle. The head-cache outputs show the
       result from the next cycle on, so the packer never dequeues one class
       in two consecutive cycles.
   * - ``pk_rd_valid``, ``pk_rd_cell``
     - Cell read. ``adm_rd_data`` holds the cell exactly ``PAL_TX_RD_LAT``
       cycles later. Every read is served; the ingress write yields.
   * - ``pk_free_valid``, ``pk_free_cell``, ``pk_free_class``
     - Frees a cell that the packer discarded (its carry cell and the rest
       of a packet whose start was sent, when a flush runs).
   * - ``rp_free_valid[k]``, ``rp_free_cell[k]``, ``rp_free_class``
     - Up to four cell frees per cycle from the replay controller, all of
       one class (one descriptor per cycle).

Packer and replay controller (``pal_rpl``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Signal
     - Meaning
   * - ``rp_window_open``
     - A new data flit may be committed.
   * - ``rp_next_seq``
     - Sequence number of the next new data flit. It advances in the cycle
       after ``pk_commit_valid``.
   * - ``rp_send_seq``
     - Sequence field of a normal control flit: the replay pointer while a
       replay is pending, otherwise ``rp_next_seq``.
   * - ``pk_commit_valid`` and ``pk_commit_*``
     - A new data flit was committed with number ``rp_next_seq``: class,
       slot offset of its first slot in its first cell (``start``, 0 to 3),
       slot count (1 to 15), EOP mask, and the cells it touches in slot
       order (unused entries zero). A cell is freed when the flit that holds
       its last slot is acked, which the replay controller derives from
       ``start`` and the slot count.
   * - ``rp_rpl_valid`` and ``rp_rpl_*``
     - The next flit to replay, with its original number and layout. While
       it is high the packer sends no new data flit. ``pk_rpl_take`` pulses
       when the packer has taken it; the next descriptor may follow a few
       cycles later.
   * - ``rp_oldest``
     - Oldest unacked sequence number (``rp_next_seq`` when none is
       unacked). The valid ack range is ``rp_oldest - 1`` to
       ``rp_next_seq - 1``, modulo the sequence space.
   * - ``rp_unacked``, ``rp_ack_progress``, ``rp_retrain_req``
     - Some flit is unacked; an ack freed at least one descriptor (pulse);
       rewinds since the last ack progress exceed the replay threshold
       (level, cleared by ack progress or a flush).
   * - ``rp_rewind``, ``rp_timer_replay``, ``rp_lost_cnt``
     - Counter events: a rewind by NAK or timer, a rewind by the timer, and
       cells freed as lost by a flush in this cycle.
   * - ``rp_flush_busy``
     - The flush walk over the descriptor ring is running. The window stays
       shut until it ends.

Packer, coalescer (``pal_coal``) and link control
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Signal
     - Meaning
   * - ``co_ack_seq``, ``co_nak``, ``co_cred0``, ``co_cred1``
     - Header ack, NAK flag and the two credit entries for the next flit.
   * - ``pk_fields_take``
     - Pulse in the cycle in which the packer latches the four fields above
       into a flit that will be sent (data or normal control). The
       coalescer then clears the NAK, advances the credit rotation and
       restarts its coalescing timer. The fields change no earlier than the
       next cycle.
   * - ``co_ctrl_req``
     - A normal control flit is wanted (NAK pending, coalescing bound or
       refresh interval reached). It is sent only at a boundary where no
       data flit is ready, and ``pk_fields_take`` clears it.
   * - ``co_credit_avail[c]``
     - Far-end credit of class ``c`` in cells, never below zero or above the
       limit. It reflects ``pk_sent_*`` from the next cycle on.
   * - ``pk_sent_valid``, ``pk_sent_class``, ``pk_sent_cells``
     - New cells (1 to 4) that a committed data flit took far-end credit
       for. It is raised in the same cycle as ``pk_commit_valid``.
   * - ``pk_ctrl_done``, ``pk_tx_idle``
     - The requested INIT or INIT_ACK flit was committed (pulse); no flit is
       on the wire or in the packer pipeline.
   * - ``pk_flit_sent``, ``pk_nak_sent``, ``pk_lost``
     - Counter events: a flit left, a flit carrying the NAK flag left, a
       cell was discarded by a flush.

Receive checker (``pal_rxchk``) to the other units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Signal
     - Meaning
   * - ``rc_acc_valid`` and ``rc_acc_*``
     - Pulse with an accepted data flit: class, slot count, EOP mask and
       the fifteen slots (slot ``s`` at bits ``[128s +: 128]``, byte 0 of the
       slot lowest). At most one pulse every four cycles.
   * - ``rc_ack_valid``, ``rc_ack_seq``, ``rc_ack_nak``
     - Ack and NAK flag of a flit that passed CRC and the header checks.
   * - ``rc_cred_valid``, ``rc_cred_field``
     - Credit field of a flit that passed CRC and the header checks.
   * - ``rc_nak_req``
     - Pulse: a NAK must be sent.
   * - ``rc_ack_local``
     - Number of the last data flit accepted in order (all ones after a
       reset or flush).
   * - ``rc_init_valid`` and ``rc_init_*``
     - An INIT or INIT_ACK with good CRCs arrived: subtype, sender tag
       (sequence field), echoed tag (ack field) and the sender-active bit.
   * - ``rc_normal_valid``
     - A normal flit passed CRC and the header checks.
   * - ``rc_crc_err`` ... ``rc_flit_rcvd``
     - Counter events.
   * - ``co_ledger_sent[c]``, ``co_ledger_rcvd[c]``
     - Cells sent ``S`` and last total received ``R`` for the credit total
       check. A total ``T`` is in range when ``(T - R) mod 4096`` is at most
       ``(S - R) mod 4096``.
   * - ``rb_used[c]``
     - Cells of class ``c`` held in the receive buffer, counting every cell
       accepted up to the previous cycle.

Receive buffer (``pal_rxbuf``) to the coalescer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Signal
     - Meaning
   * - ``rb_release_valid``, ``rb_release_class``
     - One cell of the class was read for egress and freed, so its released
       total grows by one.
