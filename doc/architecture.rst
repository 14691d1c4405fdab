Architecture
============

``pal_bridge`` runs on one clock of 400 MHz, shared with the PHY's parallel
interface, and one active-low asynchronous reset. Packets enter on a
512-bit AXI4-Stream slave as 64-byte cells and wait in a 128 KB transmit
store. The packer builds 256-byte flits from them and sends each flit as
four 512-bit beats. Every unacked flit is kept as a descriptor that points
into the transmit store, so the store is also the replay store. The far
bridge checks each flit, keeps the payload in a 64 KB receive store and
delivers the packets on its AXI4-Stream master. What is seen at the ports
and registers is specified in the interface specification.

Block diagram
-------------

::

                 +-----------------------------------------------------+
   s_axis ------>| pal_adm                  pal_pack                   |
   die credit <--|  admission, die credits   class choice, slots,      |
                 |  transmit store 2,048  --> header, credit field, ---+--> phy_tx
                 |  cells, class queues       CRC, beats               |
                 |        ^                      ^      |              |
                 |        | cell frees           |      | commit       |
                 |        |                      |      v              |
                 |        +------------------ pal_rpl                  |
                 |                             descriptor ring, window,|
                 |                             ack walk, rewind, timer |
                 |                                 ^                   |
                 |  pal_coal                       | ack, NAK          |
                 |   released totals, ack/NAK <----+------------+      |
                 |   to send, far-end ledger       |            |      |
                 |        ^                        |            |      |
                 |        | releases          pal_rxchk <-------+------+<-- phy_rx
                 |        |                    CRC, header and  |      |
   m_axis <------| pal_rxbuf <---------------- sequence checks  |      |
   m_xoff ------>|  receive store 1,024 cells, class queues,    |      |
                 |  egress scheduler, XOFF, abort beats         |      |
                 |                                              |      |
   APB, irq <--->| pal_lnk   link states, INIT handshake, retrain,     |
   retrain <---->|           flush, registers, counters, interrupt     |
                 +-----------------------------------------------------+

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Module
     - Prefix
     - Job
   * - ``pal_adm``
     - ``adm_``
     - Ingress stream, cell admission with reserved minimums and dynamic
       thresholds, best-effort drop and cut, die credits, the transmit
       cell store and the per-class transmit queues.
   * - ``pal_pack``
     - ``pk_``
     - Class choice by deficit round robin, slot packing across cells and
       packets, header and credit fields, CRC, transmit beats, replayed
       flits, and the discard of started packets in a flush.
   * - ``pal_rpl``
     - ``rp_``
     - Descriptor ring, sequence numbers and window, ack walk and cell
       release, rewind on NAK or timer, rewind count.
   * - ``pal_rxchk``
     - ``rc_``
     - Receive beats, CRC check, header and sequence checks, duplicate
       discard, NAK requests.
   * - ``pal_coal``
     - ``co_``
     - Released totals, the ack and NAK to send, credit-field rotation,
       control-flit timers, far-end credit ledger.
   * - ``pal_rxbuf``
     - ``rb_``
     - Cell reassembly, receive cell store, per-class receive queues,
       egress scheduler, XOFF, abort beats, credit release.
   * - ``pal_lnk``
     - ``lk_``
     - Link state machine, session tags, INIT handshake, retrain
       handshake, flush, APB registers, counters and interrupt.

Both stores are built from ``pal_cell_store`` (banked single-port cell
memory with its free bitmap and bank-steered allocator) and
``pal_cell_queue`` (per-class linked lists in a 1R1W link table with an
eight-cell head cache per class). The common pieces are a CRC-32 slice
and shift, a FIFO, a skid buffer, a round-robin arbiter and a
find-first-set. Assertions sit in checker modules that are bound to the
units from outside the synthesized file lists.

Pipelines
---------

The stage counts below are for an unloaded bridge, from the edge at which
the input is sampled to the edge at which the output is sampled.

Ingress to first PHY beat, 10 cycles as below, and 11 in the worst case
that ``make top-latency`` measured (limit 12):

.. list-table::
   :header-rows: 1
   :widths: 40 12

   * - Stage
     - Cycles
   * - Skid buffer
     - 1
   * - Admission and cell write
     - 2
   * - Queue visible in the head cache
     - 1
   * - Class choice by deficit round robin
     - 1
   * - Commit (slots, EOP, number, descriptor)
     - 1
   * - Cell read request, macro, output register
     - 3
   * - Alignment, CRC and output
     - 1

Last PHY beat to egress, 9 cycles (limit 14):

.. list-table::
   :header-rows: 1
   :widths: 40 12

   * - Stage
     - Cycles
   * - CRC combine
     - 2
   * - Header and sequence checks, accept
     - 1
   * - Cell write
     - 1
   * - Enqueue
     - 1
   * - Egress schedule
     - 1
   * - Cell read request, macro, output register
     - 3

Replay, from an ack or NAK that passed the checks to the first replayed
beat: the ack or rewind moves the replay pointer and reads the ring in the
cycle it arrives, the descriptor is presented in the next cycle straight
from the ring's read port, and the packer then takes the usual commit,
read and output stages, or waits for the next flit boundary if a flit is
on the wire. A flit that touches five cells needs a fifth read and can
start one cycle later.

The presented descriptor is not registered again, so that a pointer moved
by an ack in the cycle after a link fall still yields its flit in time for
the retrain target. The ring's read data arrives about 220 ps into the
cycle, inside the fifth of the period that the constraints leave outside a
unit on each side. The packer's take reaches the replay controller one
cycle later, and steps the pointer only if the pointer still names the
flit shown when it was taken. An ack or rewind that moved the pointer in
between wins, and the flit already taken is still sent.

A retrain stops the transmit pipeline in two ways. A requested retrain
waits at a flit boundary: link control lowers ``lk_tx_en`` and enters
RETRAIN once the packer is idle, so the flit on the wire ends whole before
``phy_retrain_req`` rises. A fall of ``phy_link_up`` does not wait,
whichever end asked. Link control enters RETRAIN in the next cycle, and in
that first cycle out of ACTIVE the packer clears its fetch, tag, beat and
hold stages at once, as a flush does, while its scheduling state (carry,
deficits, open packets) stays. The cut flit and every flit committed
behind it are replayed from their descriptors. The replay controller sees
``phy_link_up`` itself and moves its pointer to the oldest unacked flit in
the cycle of the fall, a cycle before link control changes state. A flit
committed in that cycle has its descriptor written in the same cycle, so
the pointer stays on it, and the read of that entry takes the written
descriptor from a register, because the ring returns the old entry. When
both ends ask at once, the link can fall for the other end's request in
the first cycle of this end's ``phy_retrain_req``. Link control then
withdraws its request in the next cycle, so that a training of one cycle
is not followed by a second one for a request it already served.

The carry register in the beat stage is loaded by the read of the last
cell of a new flit that ends mid-cell. A stop can drop that read, so after
a stop that finds the pipeline busy, the next new flit of the carry class
reads the carry cell again from the store, as a replayed flit does. It
takes one more cycle, once.

The first replayed flit after a retrain is presented one cycle after the
pointer moved. The packer takes it while the link is down, reads its cells
and keeps the flit as four aligned beats in a hold in the beat stage
(2,048 flip-flops). It skips the first cycle of RETRAIN, because on a
requested retrain the descriptor shown in that cycle can still be the one
from before the pointer moved. The ack, NAK and credit fields are not
held. They are bound, and both CRCs computed, as the held flit leaves, as
for any other flit. The held flit goes at the first boundary at which a
data flit may start, unless link control asks for an INIT or INIT_ACK, and
its first beat is sampled 3 cycles after link-up (``make top-retrain``,
limit 8). If the link comes up while the cells are still being read, beat
0 goes straight on when the link is open as it reaches the beat stage, and
otherwise the flit waits until the hold is full. While a flit is held or
on its way to the hold, the packer commits no other data or normal control
flit, because a normal control flit would already carry the sequence
number after the held one. A flush empties the hold, and so does the stop
on entry to another retrain, after which the oldest flit is fetched again.
With training of one cycle, RETRAIN lasts one cycle and no flit is fetched
ahead. The replayed flit then goes by the usual path from the first ACTIVE
cycle. Its first beat is sampled 8 cycles after link-up at worst
(``make top-retrain``), when its first cell must be read ahead of beat 0
and an ack moved the pointer in the cycle after the fall.

The ack walk frees one descriptor per cycle and up to four cells per
cycle. A flit takes four cycles on the wire, so the walk keeps up with
any ack pattern. The window check runs ahead of commit by a pipeline of at
most two flits, which the 32 descriptors of headroom absorb.

Egress scheduler
----------------

The egress scheduler in ``pal_rxbuf`` picks at most one class per cycle
and sends the head cell of its queue to the receive store's read port. A
scheduled beat keeps a place in its class's count from the cycle it is
scheduled until the edge at which the die takes it. A class may hold
``PAL_XOFF_BEATS`` (5) places, and all classes together six, which is
the depth of the output FIFO that keeps beats while ``m_axis_tready`` is
low. The class's limit is also the XOFF bound, because the scheduler
never picks a class whose sampled XOFF is high and every beat past it
will leave.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Step of one beat
   * - 0
     - Class choice from the XOFF sampled at the edge before and the
       places left, dequeue of head-cache entry 0.
   * - 1
     - Read request register and the bank check against the cell write.
       The cell is freed and its credit released when the read is taken.
   * - 2
     - Macro read from the registered address.
   * - 3
     - Macro output, bank select.
   * - 4
     - Read data register, beat on ``m_axis`` (or into the output FIFO).
   * - 5
     - A beat taken at the edge that ends cycle 4 has freed its place,
       and the class can be chosen for it.

A place therefore comes back five cycles after it was taken, and five
places let one class alone be chosen in every cycle. Every beat of a
class that XOFF stops is already counted in those five, and with TREADY
high four of them are still to leave when XOFF is sampled.

Three ways of reaching one beat per cycle for one class were weighed:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Approach
     - Outcome
   * - Shorten the loop to three cycles
     - Rejected. The read alone takes three cycles, so the class choice
       would have to drive the store address in the cycle that
       ``m_xoff`` and ``m_axis_tready`` arrive. That puts the round-robin
       search, the head-cache select and the bank check between the
       input ports and the macro inputs in one cycle, which the pipeline
       is built to avoid at 400 MHz.
   * - Fetch ahead and squash
     - Rejected. The bound stays at three, but dequeue, cell free and
       credit release must wait until a beat leaves, the scheduler must
       read up to five head-cache entries ahead where four are visible,
       and squashed cells need a second read that meets bank conflicts
       again. It adds a squash and re-fetch path to the scheduler.
   * - Raise the bound to five beats
     - Chosen. The per-class counters grow by one bit, and the room left
       in each is registered with the counts, so no compare sits in front
       of the class choice. The read path and the release timing are
       unchanged, and the scheduler keeps more than 800 ps of slack
       before buffering (``make synth-rxbuf``). The cost falls on the
       die, which must take five beats of each class after it raises XOFF
       instead of three, 40 beats (2.5 KB) over eight classes instead of
       24.

The bound may not exceed eight beats, the most that the die holds of each
class, so a later change to the store read latency has three beats of
room.

One class alone
~~~~~~~~~~~~~~~

With every register at its reset value and one class loaded in both
directions, ``make top-goodput_one_class`` (lossless) and ``make
top-goodput_one_class_be`` (best-effort) measure 93.75% of the raw rate
at the far egress, which is the payload share of a flit (15 slots of 16).
The die credits (CREDIT_CAP 64), the admission thresholds (MIN 64, ALPHA
3), deficit round robin (QUANTUM 15) and the far-end credit loop therefore
do not hold the class below the link in those runs. The far-end credit in use peaks at 46 of the 128 cells of
CREDIT_LIMIT and RX_ALLOC, so the credit loop has room. The testbench die
uses each die credit at once, so the run does not show how slow a die can
be before CREDIT_CAP (64 at reset) limits it. At one credit per cycle, 64
outstanding credits cover a die that takes up to about 64 cycles from a
credit to its beat, which is an estimate and was not run.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Memory
     - Size
     - Implementation
   * - Transmit cell store
     - 2,048 x 512
     - 8 banks of 256 cells. A bank is two ``fakeram7_256x256``
       single-port macros side by side (16 macros).
   * - Receive cell store
     - 1,024 x 512
     - 4 banks of 256 cells, two ``fakeram7_256x256`` each (8 macros).
   * - Transmit link table
     - 2,048 x 12
     - ``fakeregfile_128x64`` 1R1W macros, four 12-bit words packed into
       each 64-bit row with the write mask (4 macros).
   * - Receive link table
     - 1,024 x 11
     - As above, four words to a row (2 macros).
   * - Descriptor ring
     - 128 entries
     - ``fakeregfile_128x64`` macros, the descriptor word tiled across
       macros.
   * - Free bitmaps, head caches, ledgers, counters
     - 4,096 bits or fewer each
     - Flip-flops.

Every memory is reached through ``pal_ram_sp`` or ``pal_ram_1r1w``. An
array of more than 4,096 bits maps to the macros above, and a smaller one
is a register array. Simulation uses the project's own models of the two
macros.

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
       starts no other data flit. A fall of ``phy_link_up`` does not wait
       for it: in the first cycle of RETRAIN or FAILED after ACTIVE the
       packer drops every flit in its pipeline.
   * - ``lk_flush``
     - Pulse that starts a flush in every unit (peer INIT received while
       ACTIVE, software re-init, leaving FAILED).
   * - ``lk_retrain_start``
     - Pulse on entry to RETRAIN. The replay controller moves its replay
       pointer to the oldest unacked flit and presents that descriptor, so
       the packer can fetch its cells while the link is down. It has done so
       already in the cycle of a link fall, from ``phy_link_up`` in ACTIVE.
       The pulse also restarts the rewind count.
       The packer does not use this pulse. It sees the entry in
       ``lk_state``.
   * - ``lk_relink``
     - Pulse when ``phy_link_up`` rises and the link returns to ACTIVE after
       a retrain. The receive checker clears its NAK-sent state.
   * - ``lk_ctrl_req``, ``lk_ctrl_subtype``, ``lk_ctrl_tag``,
       ``lk_ctrl_echo``, ``lk_ctrl_active``
     - Request for one INIT or INIT_ACK control flit, held until
       ``pk_ctrl_done``. It wins the next flit boundary over every other
       flit. A periodic INIT or INIT_ACK that is still waiting is withdrawn
       on entry to ACTIVE.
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
     - The flit at the replay pointer, with its original number and layout,
       shown from the cycle after the pointer moved. While it is high the
       packer sends no new data flit. ``pk_rpl_take`` pulses in the cycle
       after the packer took the flit shown, at a data boundary in ACTIVE
       or, for the oldest flit, in RETRAIN. It steps the pointer only if the
       pointer still names that flit, and the next descriptor follows a
       cycle later.
   * - ``rp_oldest``
     - Oldest unacked sequence number (``rp_next_seq`` when none is
       unacked). Outside a flush walk the valid ack range is
       ``rp_oldest - 1`` to ``rp_next_seq - 1``, modulo the sequence space.
   * - ``rp_unacked``, ``rp_ack_progress``, ``rp_retrain_req``
     - Some flit is unacked; an ack freed at least one descriptor (pulse);
       rewinds since the last ack progress exceed the replay threshold
       (level, cleared by ack progress, a flush or entry to RETRAIN).
   * - ``rp_rewind``, ``rp_timer_replay``, ``rp_lost_cnt``
     - Counter events: a rewind by NAK or timer, a rewind by the timer, and
       cells freed as lost by a flush in this cycle.
   * - ``rp_flush_busy``
     - The flush walk over the descriptor ring is running. The window stays
       shut until it ends. The walk still holds the old session's numbers,
       but the new session has sent nothing yet, so while it runs the
       receive checker takes only the all-ones ack as in range.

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
     - Pulse in the cycle in which the header of a data or normal control
       flit is in the beat stage and the packer binds the four fields
       above to it. The packer drives the header beat in the next cycle
       unless ``phy_link_up`` is low in this one or it is the first cycle
       of RETRAIN or FAILED after ACTIVE. The coalescer keeps the fields it
       offered in the bind cycle and takes them at the edge that ends the
       header beat, when ``phy_tx_flit_start`` is high and that edge
       samples ``phy_link_up`` high. A header beat that the PHY refuses,
       or that the packer drops, therefore takes nothing, and a flit whose
       header beat was accepted takes even when a link fall then cuts it
       short. A header bound in a flush cycle takes nothing. A take marks
       the ack and the two totals carried as sent, clears the NAK and the
       owed ack, advances the credit rotation, restarts the ack and
       refresh timers and restarts the wait of the two classes carried.
       Every other pending total keeps its wait, and a NAK request or a
       duplicate that arrives in the bind cycle or later stays owed. The
       fields change from the cycle after the take.
   * - ``co_ctrl_req``
     - A normal control flit is wanted (NAK pending, coalescing bound or
       refresh interval reached). It is sent only at a boundary where no
       data flit is ready. A take of the fields clears it unless a due total
       is left out of the flit, which keeps it up until a flit carries
       that total.
   * - ``co_ctrl_more``
     - A due total is left out of the two credit entries now offered, so a
       control flit is wanted even after the next take. A flit takes the
       fields 6 cycles after its commit (7 for a replayed flit with a start
       offset), at least two cycles after the next flit boundary, so at
       that boundary ``co_ctrl_req`` still counts what the flit in the
       pipeline will carry. While the pipeline holds a flit, and from the
       cycle in which a replayed flit starts from the hold until its take,
       the packer commits a normal control flit on this signal instead.
       Control flits can then leave 4 cycles apart.
   * - ``co_credit_avail[c]``
     - Far-end credit of class ``c`` in cells, never below zero or above the
       limit. It reflects ``pk_sent_*`` from the next cycle on.
   * - ``pk_sent_valid``, ``pk_sent_class``, ``pk_sent_cells``
     - New cells (1 to 4) that a committed data flit took far-end credit
       for. It is raised in the same cycle as ``pk_commit_valid``.
   * - ``pk_ctrl_done``, ``pk_tx_idle``
     - The requested INIT or INIT_ACK flit was committed (pulse); no flit is
       on the wire or in the packer pipeline. A replayed flit that waits in
       the hold for link-up counts as idle, so a new retrain can start.
   * - ``pk_commit_valid``
     - The pulse that the replay controller takes as a new data flit. Link
       control counts that flit as unacked in this cycle, because
       ``rp_unacked`` shows it only from the next one. A link fall sampled
       at the edge that ends the cycle therefore counts the flit in
       RETRAINS and against RETRAIN_LIMIT. A requested retrain cannot
       enter at that edge, because ``lk_tx_en`` is low for two cycles
       before it.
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
   * - ``rc_dup``
     - Pulse: a duplicate data flit was dropped. Besides counting it, the
       coalescer treats it as an ack owed again, so a control flit carries
       the ack within the coalescing bound although the ack has not moved.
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
