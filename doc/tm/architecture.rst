Traffic manager architecture
============================

The traffic manager (top ``pal_tm``) is the I/O die's egress traffic
manager. Packets arrive on one 512-bit stream, each naming its class and
its output port, and wait in a 256 KB shared cell buffer until a per-port
scheduler sends them to one of eight Ethernet MACs. The block decides which
packets the buffer takes, stops lossless classes at the source before the
buffer runs out, and shares each port between classes by strict priority,
deficit round robin and rate shaping. It runs on one 400 MHz clock with one
active-low asynchronous reset.

The rules seen at the ports and registers are in the traffic manager's
interface specification (``doc/tm/interface.rst``). This document describes
how the block is built. Sizes, widths and field layouts are defined in
``rtl/tm/include/pal_tm_params.vh`` and ``pal_tm_cell.vh``, and the
register map in ``pal_tm_regs.vh``.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 20 16 8 56

   * - Unit
     - Module
     - Prefix
     - Job
   * - Ingress
     - ``pal_tm_in``
     - ``ti_``
     - AXI4-Stream slave, one packet context per class, queue tail table,
       length, TKEEP, abort and oversize checks, cell writes, enqueue at
       packet end, cut handoff to the discard walker.
   * - Admission and accounting
     - ``pal_tm_adm``
     - ``ta_``
     - Per-class and per-queue cell counts, reserved minimums, shared pool
       with dynamic thresholds, lossless headroom, the answer for every
       beat, per-class XOFF.
   * - Cell buffer
     - ``pal_tm_buf``
     - ``tb_``
     - 16 banks of single-port macros, one write and two reads per cycle,
       per-bank free bitmaps, the allocator with its cap, the discard
       walker.
   * - Queue manager
     - ``pal_tm_qm``
     - ``tq_``
     - Head cell, packet, cell and byte counts of 64 queues, head advance
       from read data.
   * - Scheduler and read engine
     - ``pal_tm_sch``
     - ``ts_``
     - Per-port choice of the next queue (pause, strict priority, DWRR,
       queue and port shapers), per-port packet walk, up to two reads per
       cycle.
   * - Port output
     - ``pal_tm_out``
     - ``to_``
     - Per-port cell FIFO, start rule, 512 to 64-bit conversion, eight
       AXI4-Stream masters.
   * - Registers
     - ``pal_tm_regs``
     - ``tr_``
     - APB, configuration, the per-queue window, counters, status,
       interrupt.

The common blocks of the bridge (``pal_fifo``, ``pal_skid``,
``pal_rr_arb``, ``pal_ffs``, ``pal_ram_sp``) are used where they fit. Each
unit has its own folder under ``rtl/tm`` with a file list named after it,
and ``rtl/pal_tm.f`` lists them all.

Queues and cells
----------------

Queue ``q`` holds the packets of class ``c`` for port ``p``, with
``q = 8p + c`` (``{port, class}``). Class 7 is the highest priority.

The buffer holds 4,096 cells of 64 bytes in 16 banks of 256 rows. Cell
``n`` is row ``n[11:4]`` of bank ``n[3:0]`` (``{row, bank}``), so
consecutive cell numbers fall in consecutive banks. Each bank is two
``fakeram7_256x256`` macros for the cell's 512 data bits and one
``fakeram7_256x32`` macro for its side field.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 11:0
     - NEXT
     - The next cell of the queue's chain: the packet's next cell, or
       after a last cell the queue's empty tail cell.
   * - 12
     - EOP
     - The cell is the last cell of its packet.
   * - 18:13
     - BYTES
     - For a last cell, its byte count less one (0 for 1 byte, 63 for 64).
       Zero in every other cell.
   * - 31:19
     - (none)
     - Written as zero.

The side fields of a bank are one 256 x 32 array, which ``pal_ram_sp``
maps to ``fakeram7_256x32``. Its simulation model is in ``dv/models``, and
``tm.mk`` adds its library to synthesis and its model to elaboration.

A read tag travels with every read and returns with its data.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 5:0
     - QUEUE
     - The queue that owns the cell. Its port is ``QUEUE[5:3]``.
   * - 6
     - WALK
     - A read of the discard walker. Such reads never leave the buffer.

Chains and reserved cells
~~~~~~~~~~~~~~~~~~~~~~~~~

Each queue is one chain of cells, and every cell is written once with its
data and side field together. Every queue therefore holds one empty cell at
its tail, and every open packet holds the cell its next beat will fill.
These are the reserved cells, at most 72 (64 tails and 8 next cells).

* A first beat fills its queue's tail cell. A middle beat fills the
  packet's next cell.
* Every written beat takes one new cell from the allocator and writes it
  into NEXT: the packet's next cell for a beat that is not last, the
  queue's new tail for a last beat.
* Enqueue at a last beat moves the queue's tail to the new tail in the
  tail table and adds the packet to the queue manager. No RAM is written.

The ingress keeps the tail table (64 entries of 12 bits), because only the
ingress reads and moves it. The queue manager keeps the heads. An empty
queue's head equals its tail, so the queue manager never needs the tail.
Out of reset the tail and head of queue ``q`` are cell ``q``, so rows 0 to
3 of every bank are reserved and every other cell is free.

A reserved cell stays reserved from its take until it stops being a tail
or a next cell: a next cell when its beat writes it, a tail when its
packet is enqueued, and an open packet's next cell when the packet is cut.
Writing a tail with a first beat does not release it. The allocator counts
the reserved cells of each bank from these events.

Pipeline
--------

Cycle ``n`` is the clock period that ends with edge ``n``. A signal is "in
cycle ``n``" when it holds during that period and is sampled at edge
``n``. The table follows one packet through an unloaded block, its last
ingress beat in cycle 0.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Cycle
     - Unit
     - Step
   * - 0
     - (source)
     - Last beat on ``s_axis``.
   * - 1
     - in
     - Stage 1. Beat registered, class context read. A first beat reads
       the tail table for its queue. Every beat that is being taken asks
       admission (``ti_adm_*_s1``).
   * - 2
     - in, adm, buf
     - Stage 2. Admission answers (``ta_ans_s2``). A taken beat takes the
       allocator's cell (``ti_alloc_take_s2``). A last beat writes the new
       tail into the tail table. ``ti_wr_bank_s2`` names the bank written
       in cycle 3.
   * - 3
     - in, buf, qm
     - Stage 3. Cell write (``ti_wr_*_s3``) into the bank macros. A last
       beat enqueues (``ti_enq_*_s3``). A cut hands its chain to the
       walker (``ti_cut_*_s3``).
   * - 4
     - sch
     - ``tq_ready`` shows the packet. Candidate masks are registered.
   * - 5
     - sch
     - Strict priority and DWRR form the port's proposal, registered.
   * - 6
     - sch
     - The idle port commits its proposal, and the first cell's read is
       granted.
   * - 7
     - buf
     - ``ts_rd0_*`` or ``ts_rd1_*`` in this cycle. The bank macro samples
       the address at the end of the cycle.
   * - 8
     - buf
     - Macro output.
   * - 9
     - buf, out, sch, qm
     - ``tb_rd*_*`` returns the cell's data, side field and tag. The cell
       is freed. The scheduler grants the next read of the packet from
       NEXT. On EOP the port is idle from the next cycle, and commits its
       proposal then.
   * - 10
     - out
     - The cell is in the port FIFO. The start rule holds (the packet's
       last cell is held, or its next read is in flight), and the first
       beat is registered.
   * - 11
     - out
     - First beat on the port's ``m_axis``.

The unloaded latency from the last ingress beat to the first port beat is
11 cycles for a one-cell packet, against a target of at most 12. A longer
packet starts a cycle later, when the read of its second cell is issued in
cycle 11. The steps add up as below.

.. list-table::
   :header-rows: 1
   :widths: 60 14 26

   * - Step
     - Cycles
     - Cycles above
   * - Ingress: beat registered, context and tail read
     - 1
     - 1
   * - Ingress: admission decision and cell allocation
     - 1
     - 2
   * - Ingress: cell write, enqueue on the last beat
     - 1
     - 3
   * - Scheduler: candidates, then the proposal
     - 2
     - 4 to 5
   * - Read engine: arbitration, bank read, return register
     - 3
     - 6 to 8
   * - Output: FIFO and first beat registered
     - 2
     - 9 to 10

Ingress takes one beat per cycle, so at most one cell is written and one
packet enqueued per cycle. Every written cell is read once, so reads
average at most one per cycle, and the second read port covers bursts of
short cells. A full cell drains from a port in eight cycles.

Forwards
--------

Three forwards are part of the pipeline and of its protocol model: the
plan's two, on the tail and on the count, and the context forward that the
model found (finding T1 in the design review).

**Context forward, in ``pal_tm_in``.** Two beats of one class in
consecutive cycles meet in the class context: the first is in stage 2 and
writes the context at the end of the cycle, while the second reads it in
stage 1. The second beat takes the context as stage 2 leaves it (state,
queue, byte count and latched MAX_LEN), and reads the next cell from the
context in stage 2, after the write. Without this, the second beat of a
packet would see the context still idle and be taken as a new first beat,
and the cell the first beat took would be lost.

**Tail forward, in ``pal_tm_in``.** A last beat writes its new tail into
the tail table at the end of stage 2. A first beat of the same queue in
stage 1 in that same cycle would read the old tail, the cell the last beat
just wrote. Both beats are of one class, so they meet in one context. When
the beat in stage 2 is a last beat of the same queue and takes a cell
(``ti_alloc_take_s2``), the first beat takes ``tb_alloc_cell`` of that
cycle. When that last beat is cut instead, the old tail stays the tail and
the first beat takes it from the table. A first beat one cycle later reads
the table and needs no forward. Back-to-back one-beat packets on one queue
therefore fill distinct cells. The same path gives a middle beat the next
cell that the beat before it took in the same cycle.

**Count forward, in ``pal_tm_sch``.** Each port keeps a proposal, the
queue it would start next, formed in every cycle from candidates
registered the cycle before, and registered itself. A port whose packet's
last read returns in cycle R (``tb_rd*_side`` with EOP) is idle from cycle
R + 1, and an idle port commits its proposal and has its first read
granted in the same cycle. The queue manager decrements the packet count
only at the end of cycle R, and a proposal formed from candidates of
cycles up to R would still count the finished packet. While a port reads a
packet of queue q, its candidates therefore use ``tq_ready2`` for q (two
or more packets), so the proposal never counts the packet being read. The
commit reads ``tq_head``, which has moved to NEXT by cycle R + 1, so the
returned pointer needs no forward. The scheduler never starts the finished
packet a second time, and never reads the queue's empty tail as a packet.

Allocation and the write-run bound
----------------------------------

The allocator offers one free cell in every cycle, ``tb_alloc_cell``. It is
decoded in the cycle from registers of the buffer: each bank's lowest free
row, the reserved counts, the round-robin pointer and the bank written in
the cycle (``ti_wr_bank_s2`` of the cycle before, registered). A take uses
the cell of its cycle and removes it from the free bitmap at the end of
the cycle. The cell is picked as follows:

#. From the next bank in round-robin order after the bank of the last take
   that has a free cell, fewer than 5 reserved cells, and is not the bank
   named by ``ti_wr_bank_s2`` (the bank written in the cycle of the take).
#. If there is no such bank, the same order without the bank condition of
   ``ti_wr_bank_s2``.
#. If there is still none, the next bank that has a free cell, past the
   cap. A packet is never cut while the buffer has a free cell.

Within the bank the lowest free row is taken. Each bank's bitmap keeps its
lowest free row in a register. The bitmap registers the frees it receives
to keep their decoders out of that search, so a cell freed in cycle t is
offered from cycle t + 2 on, and ``tb_alloc_valid`` can be low for a cycle
while the only free cell of a full buffer is on its way back. The buffer
is full only when the register rules are broken.

A run of writes to one bank b on consecutive cycles is bounded as long as
rule 1 finds a bank in every cycle of the run. A cell taken in cycle t is
written in cycle t + 2 at the earliest, and rule 1 takes no cell of b in a
cycle that writes b. Every cell written in the run was therefore reserved
before the run began, so the run is no longer than b's reserved cells at
its start, at most 5 unless rule 3 took b past the cap earlier. The
ingress never writes on the beat that is cut, dropped or aborted, so a cut
never makes a tail writable again inside a run.

At most 72 cells are reserved, and 15 banks at the cap would hold 75, so
at least two banks are always below the cap. Rule 1 fails only when every
bank below the cap other than b has no free cell, that is when all 256
cells of such a bank are in use. Rule 2 can then refill b during its own
run, and the run has no bound. Rule 3 leaves a bank with more than 5
reserved cells until they are written, and its runs can be that long. The
port FIFO is sized for runs of 5, so in these states a port can see a gap
inside a frame. The interface specification states this limit.

Read engine
-----------

Each port walks its current packet cell by cell. A port wants a read when
it has a chosen packet with a known next cell, no read in flight, and
``to_room`` for the port is high. A read returns its side field two cycles
after its request. The return loads the port's next cell into a register,
and the next read of the port can be granted from the cycle after, so no
path runs from a return to a grant and a port reads at most one cell every
four cycles.

In every cycle the engine grants up to two reads for the next cycle. The
two banks must differ from each other and from ``ti_wr_bank_s2``. Ports
with ``to_low`` high go first, in round-robin order, then the other ports
in round-robin order. While ``tb_walk_urgent`` is high, the second grant
goes only to a low port and is otherwise left to the walker.

A low port's read waits at most 5 cycles for writes to its bank and at
most 4 cycles behind the seven other ports at two reads a cycle, so the
read engine's worst delay W is 9 cycles. Several low ports that need one
bank in the same cycles can add to this. The unit and top-level tests
measure it with the no-gap assertion on every port.

Discard walker
~~~~~~~~~~~~~~

A cut packet's first cell stays as its queue's tail. Its other cells form a
chain from its second cell to its unwritten next cell, and the ingress
hands that chain (first cell, last cell, cells, queue) to the walker with
``ti_cut_*_s3``. The chain's unwritten last cell is freed at the handover,
on ``tb_free2`` one cycle after ``ti_cut_valid_s3``. The written cells, if
any, join a FIFO of up to 16 chains. The walker walks two chains at once,
alternating their reads, so a read in every cycle hides the read latency.
It reads the side field of each written cell in a read slot that the
engine left free, in a bank that neither the granted reads nor the write
of that cycle use, and frees the cell on ``tb_free0`` or ``tb_free1`` when
the read returns.

Every chain of k written cells took k + 2 beats of its class, so the
walker's work grows by less than one read per cycle. While the FIFO holds
8 or more chains, ``tb_walk_urgent`` is high and the engine leaves the
second slot to the walker unless a low port needs it. The FIFO has no
back-pressure toward the ingress, and sixteen chains have not been shown
to be enough in every case. The walker's bound checker must assert that
the FIFO never overflows, and the tests that cut packets at the full
ingress rate check it.

Port output
-----------

Each port has a FIFO of 4 cells (16,384 data flops in all) and presents
each cell as up to eight 64-bit beats. ``to_room`` is high while the cells
held plus the port's read in flight are fewer than 4. ``to_low`` is high
while a packet is in progress on the port and fewer than 16 beats are
held. ``to_choose`` is high while fewer than 3 cells are held.

The first beat of a packet is presented when the FIFO holds its last cell,
or holds at least one of its cells and either a second cell or the port's
next read is in flight. A read is in flight from the cycle its
``ts_rd*_valid`` is high until its return, so the start can be decided in
the cycle of the request itself. Take the start in cycle s, with the first beat in
cycle s + 1 and the second cell's read in flight. That read returns in
cycle s + 2, the third cell's read is granted then, and after a delay of W
the third cell is in the FIFO in cycle s + 6 + W. Its first beat is beat 17
of the packet, presented in cycle s + 17, so the start rule covers W up to
10 cycles, and W is 9. From the third cell on, the FIFO fills as long as
the read engine reads a port's cells faster than one per eight cycles.

An idle port commits its proposal only while ``to_choose`` is high, so at
most 16 beats are ahead of the new packet. The scheduler registers
``pause``, registers the candidates formed from it and registers the
proposal, so a class whose pause is sampled high at edge P can still be
committed in cycle P + 2. That packet's first read is requested in cycle
P + 3 and returns in P + 5, the second read is requested in P + 6, the
start rule holds then, and the first beat is presented in P + 7. With a
delay of W on both reads it starts in cycle P + 7 + 2W, 25 cycles at
W = 9, or after the 16 beats ahead of it, whichever is later. Both are
within the pause bound of 32 cycles while ``m_axis_tready`` stays high.

A port commits in the cycle after its last read returns, so a two-cell
packet takes seven cycles from its first request to the next packet's
first request, against the nine beats it needs on the port.

Signals between units
---------------------

Every signal below is driven from a flip-flop of its source unit, or from a
RAM's registered output, unless the table says otherwise. A pulse is high
for one cycle. Buses of several ports, classes or queues hold entry ``i``
at bits ``[i*W+W-1:i*W]``.

Ingress
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 10 8 58

   * - Signal
     - To
     - Width
     - Meaning and timing
   * - ``ti_adm_valid_s1``
     - adm
     - 1
     - A beat in stage 1 that is being taken asks admission. Not raised
       for beats being discarded, for abort beats, or for a beat that the
       ingress cuts itself (TKEEP fault, oversize).
   * - ``ti_adm_first_s1``
     - adm
     - 1
     - The beat is a packet's first beat.
   * - ``ti_adm_queue_s1``
     - adm
     - 6
     - The packet's queue. Its class is ``ti_adm_queue_s1[2:0]``.
   * - ``ti_alloc_take_s2``
     - buf
     - 1
     - Pulse: the beat in stage 2 takes ``tb_alloc_cell`` of this cycle.
       Combinational from the stage 2 register and ``ta_ans_s2``.
   * - ``ti_wr_bank_valid_s2``, ``ti_wr_bank_s2``
     - buf, sch
     - 1, 4
     - The bank written in the next cycle, decoded from stage 2
       registers. Raised for every beat in stage 2 that asked admission,
       before the answer is known, so it may name a bank that is then not
       written.
   * - ``ti_wr_valid_s3``
     - buf
     - 1
     - Pulse: write one cell.
   * - ``ti_wr_cell_s3``
     - buf
     - 12
     - The cell.
   * - ``ti_wr_data_s3``
     - buf
     - 512
     - Beat data, byte ``i`` on bits ``[8i+7:8i]``. Bytes past the end of
       a last beat are written as received.
   * - ``ti_wr_side_s3``
     - buf
     - 19
     - Side field (NEXT, EOP, BYTES).
   * - ``ti_wr_release_s3``
     - buf
     - 1
     - The written cell was an open packet's next cell, and is no longer
       reserved. Low for a first beat, whose cell stays the queue's tail.
   * - ``ti_enq_valid_s3``
     - qm, buf
     - 1
     - Pulse: a packet is complete and joins its queue, in the cycle of
       its last cell's write.
   * - ``ti_enq_queue_s3``
     - qm
     - 6
     - Its queue.
   * - ``ti_enq_head_s3``
     - buf
     - 12
     - Its first cell, the queue's old tail, which is released.
   * - ``ti_enq_cells_s3``
     - qm
     - 8
     - Its cells, 1 to 144.
   * - ``ti_enq_bytes_s3``
     - qm
     - 14
     - Its bytes, 1 to 9,216.
   * - ``ti_cut_valid_s3``
     - buf
     - 1
     - Pulse: a cut packet hands its chain to the walker. Raised only when
       the packet wrote more than its first cell or holds a next cell.
   * - ``ti_cut_first_s3``
     - buf
     - 12
     - The chain's first cell (the packet's second cell).
   * - ``ti_cut_last_s3``
     - buf
     - 12
     - The chain's last cell, the packet's unwritten next cell, which is
       released.
   * - ``ti_cut_cells_s3``
     - buf
     - 8
     - Cells in the chain, the last one included.
   * - ``ti_cut_queue_s3``
     - buf
     - 6
     - The packet's queue, the owner of the chain's cells.
   * - ``ti_ev_take``, ``ti_ev_drop``
     - regs
     - 1 each
     - Pulse: a packet was taken or dropped at its first beat.
   * - ``ti_ev_class``
     - regs
     - 3
     - The class of ``ti_ev_take`` or ``ti_ev_drop``.
   * - ``ti_ev_cut``
     - regs
     - 1
     - Pulse: a packet was cut, or an abort beat came with no packet open.
   * - ``ti_ev_cut_cause``
     - regs
     - 3
     - ``PAL_TM_CUT_*``.
   * - ``ti_ev_reset_drop``
     - regs
     - 1
     - Pulse: a context's discard after reset ended at its TLAST.

Admission and accounting
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 10 8 58

   * - Signal
     - To
     - Width
     - Meaning and timing
   * - ``ta_ans_valid_s2``
     - in
     - 1
     - The answer to ``ti_adm_valid_s1`` of the cycle before. Exactly one
       cycle after every request. Decoded in stage 2 from the registered
       request and registered open flags (MU below MIN, SU below T, HU
       below HEADROOM, QM below MIN, QS below T, SHARED_USED below SHARED).
       The flags are formed from the counts after each cycle's charge and
       frees, so an answer sees every earlier charge and free.
   * - ``ta_ans_s2``
     - in
     - 2
     - ``PAL_TM_ADM_TAKE``, ``_DROP`` (first beats only) or ``_CUT``. A
       take charges one cell at the end of the cycle. The answer is
       ``_CUT`` when ``tb_alloc_valid`` is low.
   * - ``ta_xoff``
     - pin ``xoff``, regs
     - 8
     - Per-class XOFF. Set at the end of the cycle whose take starts the
       class's headroom, so it is on the pin in cycle 3 for a beat in
       cycle 0.
   * - ``ta_shared_used``
     - regs
     - 13
     - Cells taken from the shared pool.
   * - ``ta_class_cells``
     - regs
     - 8 x 13
     - Cells charged to each class, over all ports.
   * - ``ta_class_headroom``
     - regs
     - 8 x 13
     - Headroom cells in use by each lossless class.

Cell buffer
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 10 8 58

   * - Signal
     - To
     - Width
     - Meaning and timing
   * - ``tb_alloc_valid``
     - adm
     - 1
     - A free cell is offered. Low only when the buffer has no free cell.
       Decoded in the cycle from registers, as ``tb_alloc_cell``.
   * - ``tb_alloc_cell``
     - in
     - 12
     - The offered cell. A take in a cycle takes the value of that
       cycle.
   * - ``tb_rd0_valid``, ``tb_rd1_valid``
     - sch, qm, out
     - 1 each
     - A port read returns, exactly 2 cycles after its ``ts_rd*_valid``.
       Walker reads do not appear here.
   * - ``tb_rd0_data``, ``tb_rd1_data``
     - out
     - 512 each
     - Cell data.
   * - ``tb_rd0_side``, ``tb_rd1_side``
     - sch, qm, out
     - 19 each
     - Side field.
   * - ``tb_rd0_tag``, ``tb_rd1_tag``
     - sch, qm, out
     - 7 each
     - The tag of the request.
   * - ``tb_free0_valid``, ``tb_free1_valid``, ``tb_free2_valid``
     - adm
     - 1 each
     - Pulse: a cell was freed into the bitmap. 0 and 1 are the two read
       returns of the cycle (port or walker), 2 the walker's unwritten
       last cell.
   * - ``tb_free0_queue``, ``tb_free1_queue``, ``tb_free2_queue``
     - adm
     - 6 each
     - The owner of the freed cell.
   * - ``tb_walk_urgent``
     - sch
     - 1
     - The walker holds 8 or more chains.
   * - ``tb_free_cells``
     - regs
     - 13
     - Free cells in the bitmaps.

Queue manager
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 10 8 58

   * - Signal
     - To
     - Width
     - Meaning and timing
   * - ``tq_ready``
     - sch
     - 64
     - The queue holds at least one complete packet. An enqueue in cycle
       n shows in cycle n + 1, a last read returned in cycle n clears it
       in cycle n + 1.
   * - ``tq_ready2``
     - sch
     - 64
     - The queue holds at least two complete packets.
   * - ``tq_head``
     - sch
     - 64 x 12
     - Head cell of each queue. An EOP return in cycle n moves it to NEXT
       in cycle n + 1.
   * - ``tq_occ_cells``, ``tq_occ_pkts``, ``tq_occ_bytes``
     - regs
     - 13, 13, 19
     - Cells, packets and bytes held by the queue ``tr_queue_sel`` of the
       cycle before. Cells and bytes fall as each cell returns.

When an enqueue and a packet's last read return meet on one queue in one
cycle, both apply: the packet count does not change, the cells are added
and one is taken away, and the head moves to NEXT.

Scheduler and read engine
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 10 8 58

   * - Signal
     - To
     - Width
     - Meaning and timing
   * - ``ts_rd0_valid``, ``ts_rd1_valid``
     - buf, out
     - 1 each
     - A read request. The two banks differ from each other and from the
       cycle's write bank. Data returns on ``tb_rd*`` of the same number
       2 cycles later.
   * - ``ts_rd0_cell``, ``ts_rd1_cell``
     - buf
     - 12 each
     - The cell.
   * - ``ts_rd0_tag``, ``ts_rd1_tag``
     - buf, out
     - 7 each
     - The tag, WALK low.
   * - ``ts_qcfg_rate``, ``ts_qcfg_burst``
     - regs
     - 16, 16
     - Shaper settings of the queue ``tr_queue_sel`` of the cycle before.

Port output
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 10 8 58

   * - Signal
     - To
     - Width
     - Meaning and timing
   * - ``to_room``
     - sch
     - 8
     - The port's FIFO has room for one more cell, counting its read in
       flight. A grant in cycle n is counted from cycle n + 2, which is
       safe because a port has one read in flight at most.
   * - ``to_low``
     - sch
     - 8
     - A packet is in progress on the port and fewer than 16 beats are
       held.
   * - ``to_choose``
     - sch
     - 8
     - Fewer than 3 cells are held, so the port may choose its next
       packet.
   * - ``to_ev_last``
     - regs
     - 8
     - Pulse: the port sent the last beat of a packet.
   * - ``to_ev_bytes``
     - regs
     - 8 x 4
     - Bytes in the beat the port sent in this cycle, 0 to 8.

Registers
~~~~~~~~~

Every setting is a level from a register. Per-class fields are buses of 8
entries, per-port fields of 8 entries.

.. list-table::
   :header-rows: 1
   :widths: 24 10 8 58

   * - Signal
     - To
     - Width
     - Meaning and timing
   * - ``tr_enable``
     - adm
     - 1
     - CTRL.ENABLE. While low, every first beat is dropped.
   * - ``tr_shared``
     - adm
     - 13
     - SHARED.
   * - ``tr_max_len``
     - in
     - 14
     - MAX_LEN, latched by each context at a first beat.
   * - ``tr_lossless``
     - adm, in
     - 8
     - LOSSLESS mask.
   * - ``tr_sp``
     - sch
     - 8
     - SP mask.
   * - ``tr_min``, ``tr_headroom``, ``tr_xon_delta``
     - adm
     - 8 x 13 each
     - MIN, HEADROOM and XON_DELTA of each class.
   * - ``tr_alpha``
     - adm
     - 8 x 4
     - ALPHA code of each class.
   * - ``tr_quantum``
     - sch
     - 8 x 16
     - QUANTUM of each class.
   * - ``tr_port_rate``, ``tr_port_burst``
     - sch
     - 8 x 16 each
     - Port shaper settings.
   * - ``tr_qcfg_wr``
     - sch
     - 1
     - Pulse: write ``tr_qcfg_rate`` and ``tr_qcfg_burst`` into the shaper
       settings of queue ``tr_queue_sel``.
   * - ``tr_qcfg_rate``, ``tr_qcfg_burst``
     - sch
     - 16, 16
     - The values to write.
   * - ``tr_queue_sel``
     - sch, qm
     - 6
     - QUEUE_SEL, the queue of the indirect window.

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
   * - ``pal_tm_in``
     - ``s_axis_tvalid``, ``s_axis_tdata``, ``s_axis_tkeep``,
       ``s_axis_tlast``, ``s_axis_tid``, ``s_axis_tdest``,
       ``s_axis_tuser``, ``ta_ans_valid_s2``, ``ta_ans_s2``,
       ``tb_alloc_cell``, ``tr_max_len``,
       ``tr_lossless``
     - ``s_axis_tready``, ``ti_adm_*_s1``, ``ti_alloc_take_s2``,
       ``ti_wr_bank_valid_s2``, ``ti_wr_bank_s2``, ``ti_wr_*_s3``,
       ``ti_enq_*_s3``, ``ti_cut_*_s3``, ``ti_ev_*``
   * - ``pal_tm_adm``
     - ``ti_adm_*_s1``, ``tb_alloc_valid``, ``tb_free*_valid``,
       ``tb_free*_queue``, ``tr_enable``, ``tr_shared``, ``tr_lossless``,
       ``tr_min``, ``tr_alpha``, ``tr_headroom``, ``tr_xon_delta``
     - ``xoff`` (from ``ta_xoff``), ``ta_ans_valid_s2``, ``ta_ans_s2``,
       ``ta_xoff``, ``ta_shared_used``, ``ta_class_cells``,
       ``ta_class_headroom``
   * - ``pal_tm_buf``
     - ``ti_alloc_take_s2``, ``ti_wr_bank_valid_s2``, ``ti_wr_bank_s2``,
       ``ti_wr_*_s3``, ``ti_enq_valid_s3``, ``ti_enq_head_s3``,
       ``ti_cut_*_s3``, ``ts_rd*_valid``, ``ts_rd*_cell``,
       ``ts_rd*_tag``
     - ``tb_alloc_valid``, ``tb_alloc_cell``, ``tb_rd*_*``,
       ``tb_free*_*``, ``tb_walk_urgent``, ``tb_free_cells``
   * - ``pal_tm_qm``
     - ``ti_enq_valid_s3``, ``ti_enq_queue_s3``, ``ti_enq_cells_s3``,
       ``ti_enq_bytes_s3``, ``tb_rd*_valid``, ``tb_rd*_side``,
       ``tb_rd*_tag``, ``tr_queue_sel``
     - ``tq_ready``, ``tq_ready2``, ``tq_head``, ``tq_occ_cells``,
       ``tq_occ_pkts``, ``tq_occ_bytes``
   * - ``pal_tm_sch``
     - ``pause``, ``tq_ready``, ``tq_ready2``, ``tq_head``,
       ``tb_rd*_valid``, ``tb_rd*_side``, ``tb_rd*_tag``,
       ``tb_walk_urgent``, ``ti_wr_bank_valid_s2``, ``ti_wr_bank_s2``,
       ``to_room``, ``to_low``, ``to_choose``, ``tr_sp``, ``tr_quantum``,
       ``tr_port_rate``, ``tr_port_burst``, ``tr_qcfg_*``,
       ``tr_queue_sel``
     - ``ts_rd*_valid``, ``ts_rd*_cell``, ``ts_rd*_tag``,
       ``ts_qcfg_rate``, ``ts_qcfg_burst``
   * - ``pal_tm_out``
     - ``m_axis_tready``, ``tb_rd*_valid``, ``tb_rd*_data``,
       ``tb_rd*_side``, ``tb_rd*_tag``, ``ts_rd*_valid``, ``ts_rd*_tag``
     - ``m_axis_tvalid``, ``m_axis_tdata``, ``m_axis_tkeep``,
       ``m_axis_tlast``, ``to_room``, ``to_low``, ``to_choose``,
       ``to_ev_last``, ``to_ev_bytes``
   * - ``pal_tm_regs``
     - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``,
       ``ti_ev_*``, ``to_ev_*``, ``ta_xoff``, ``ta_shared_used``,
       ``ta_class_cells``, ``ta_class_headroom``, ``tb_free_cells``,
       ``tq_occ_cells``, ``tq_occ_pkts``, ``tq_occ_bytes``,
       ``ts_qcfg_rate``,
       ``ts_qcfg_burst``
     - ``prdata``, ``pready``, ``pslverr``, ``irq``, ``tr_*``

Ingress
-------

The ingress keeps one context per class: open, discarding, queue, next
cell, byte count, the packet's first and second cells, its cell count and
its latched MAX_LEN. Beats of different classes interleave freely, and each
beat reads and writes only its own class's context, in stages 1 and 2,
with the context forward above.

A beat is checked in stage 1 against its context: TKEEP all ones on a beat
that is not last and contiguous from byte 0 on a last beat, the byte count
against MAX_LEN, and an abort beat (TUSER and TLAST high). A beat that
fails is cut by the ingress and does not ask admission. A beat that
admission cuts or drops writes nothing and takes no cell.

Admission
---------

Admission answers each request in the next cycle from registered counts.
The dynamic threshold is the free shared pool shifted by the class's ALPHA
code, and the shifted value is registered, so the threshold used in cycle
n comes from the pool of cycle n - 2 at most (``PAL_TM_THRESH_AGE``). Each
take, and each free, updates the counts at the end of its cycle, and every
answer sees every earlier take. Up to three frees and one take can meet on
one class in one cycle, and all of them apply.

XOFF for a class is set at the end of the cycle whose take first uses its
headroom and goes to the pin from that register. The block's own delay is
therefore 3 cycles from the crossing beat on ``s_axis`` to XOFF on the
pin.

Protocol model
--------------

The buffer pipeline (allocation, write, enqueue, two reads, head advance,
discard walker, free) is model-checked cycle by cycle in rumur
(``model/tm_buf.m``, run by ``make tm-model``) at the smallest size at
which its requests collide. The model's findings and the rules it decided
are taken into this design as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Model
     - This design
   * - T1, a beat of a class in stage 1 reads a stale context while the
       class's previous beat is in stage 2
     - The context forward above.
   * - A cell freed in cycle t can be allocated from t + 1, and a take and
       frees in one bank in one cycle all apply
     - A take and frees in one bank in one cycle all apply, and a freed
       cell can be allocated from t + 2, one cycle later than the model.
   * - Banks at the cap are used when no bank below it has a free cell
     - The same (rule 3), after rule 2.
   * - A port's next read issues in the cycle after the return that names
       it
     - The same: it is granted in the return cycle and requested in the
       next.
   * - An enqueue and a return on one queue in one cycle both apply
     - The same.
   * - A cell counts toward its bank's cap from its allocation until its
       beat leaves stage 2
     - A cell counts from its allocation until it stops being reserved. A
       queue's tail written by a first beat stays counted until its packet
       is enqueued, so the design's counts are never lower than the
       model's.
   * - Cut packets join one discard chain with its own empty tail cell,
       linked by the cut beat's write slot (73 reserved cells)
     - The design keeps a FIFO of up to 16 cut chains and writes nothing
       for a cut (72 reserved cells). The model's results on cut cells hold
       for its chain form only.

Reset
-----

A reset empties the block. Every context leaves reset discarding, and
discards its class's beats through the next TLAST, so a packet that the
source held through the reset is never taken as a new one. The tail table,
heads, bitmaps and reserved counts return to their reset state (tails and
heads at cells 0 to 63). The port FIFOs are emptied, so a frame in
progress ends without its last beat, and the MACs' transmit paths must be
reset with the block. ``s_axis_tready`` and every ``m_axis_tvalid`` are low
in reset.
