Traffic manager interface
=========================

``pal_tm`` is an egress traffic manager for eight Ethernet MACs. You send
it packets on one 512-bit AXI4-Stream slave, each beat naming its class
(TID) and each packet its output port (TDEST). The block holds them in a
shared buffer of 4,096 cells of 64 bytes and sends each one whole on its
port's 64-bit AXI4-Stream master. It drops or takes each packet at its
first beat, stops lossless classes with a per-class XOFF before the
buffer runs out, and shares each port between its eight classes by
strict priority, deficit round robin and token-bucket shapers.

This document gives everything that can be seen at the ports and
registers. You can write a reference model and its tests from it without
the RTL. The constants named here (``PAL_TM_...``) are defined in
``rtl/tm/include/pal_tm_params.vh``, ``pal_tm_cell.vh`` and
``pal_tm_regs.vh``, and the register map for software in
``sw/pal_tm_regs.h``. Queue ``q = 8p + c`` holds class ``c`` for port
``p``. Class 7 is the highest priority.

Ports
-----

There is one clock (``clk``, 400 MHz) and one active-low asynchronous
reset. Every output is driven from a flip-flop. Every input is sampled at
the rising edge of ``clk``. A transfer on a valid and ready pair happens at
a rising edge at which both are high. Cycle ``n`` is the clock period that
ends with edge ``n``, and a signal "in cycle ``n``" is the value sampled at
that edge. Buses of the eight ports hold port ``p`` at bits
``[W*p+W-1:W*p]``.

.. list-table::
   :header-rows: 1
   :widths: 22 6 7 65

   * - Port
     - Dir
     - Width
     - Meaning and timing
   * - ``clk``
     - in
     - 1
     - Clock.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low. Its rising edge must not coincide
       with a rising edge of ``clk``.
   * - ``s_axis_tvalid``
     - in
     - 1
     - Ingress beat valid.
   * - ``s_axis_tready``
     - out
     - 1
     - Ingress ready. Low in reset and at the first edge after it, high
       in every other cycle. The block never stops the source with it.
   * - ``s_axis_tdata``
     - in
     - 512
     - Beat ``b`` of a packet carries packet bytes ``64b`` to ``64b+63``,
       byte ``i`` of the beat on bits ``[8i+7:8i]``.
   * - ``s_axis_tkeep``
     - in
     - 64
     - Byte ``i`` of the beat is valid. See Ingress.
   * - ``s_axis_tlast``
     - in
     - 1
     - Last beat of a packet.
   * - ``s_axis_tid``
     - in
     - 3
     - Class of the beat.
   * - ``s_axis_tdest``
     - in
     - 3
     - Output port, taken from a packet's first beat.
   * - ``s_axis_tuser``
     - in
     - 1
     - With ``s_axis_tlast``, marks an abort beat.
   * - ``xoff``
     - out
     - 8
     - Per-class XOFF, a level. Bit ``c`` high asks the source to stop
       class ``c``. Low in reset, and always low for a lossy class.
   * - ``m_axis_tvalid``
     - out
     - 8
     - Port beat valid, one bit per port. Low in reset.
   * - ``m_axis_tready``
     - in
     - 8
     - Port ready, from the MAC.
   * - ``m_axis_tdata``
     - out
     - 512
     - 64 bits per port. Beat ``k`` of a packet carries packet bytes
       ``8k`` to ``8k+7``, byte ``i`` on bits ``[8i+7:8i]`` of the port's
       word.
   * - ``m_axis_tkeep``
     - out
     - 64
     - 8 bits per port. All ones except on a last beat, where it is
       contiguous from bit 0.
   * - ``m_axis_tlast``
     - out
     - 8
     - Last beat of a packet, one bit per port.
   * - ``pause``
     - in
     - 64
     - Bit ``8p+c`` pauses class ``c`` on port ``p``. A level, from the
       MAC's priority flow control receiver.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB control.
   * - ``paddr``
     - in
     - 12
     - APB byte address. Registers are 32-bit words on 4-byte boundaries.
   * - ``pwdata``
     - in
     - 32
     - APB write data.
   * - ``prdata``
     - out
     - 32
     - APB read data, valid in the access phase.
   * - ``pready``
     - out
     - 1
     - High in every cycle out of reset, so every access takes two
       cycles. Low in reset.
   * - ``pslverr``
     - out
     - 1
     - Error response, valid in the access phase.
   * - ``irq``
     - out
     - 1
     - Interrupt, active high, level. Low in reset.

Ingress
-------

``s_axis_tready`` is high in every cycle out of reset, so a beat transfers
at every edge at which ``s_axis_tvalid`` is high. All flow control is by
XOFF and by dropping.

Beats of different classes may interleave beat by beat. The beats of one
class belong to one packet at a time, and a packet's first beat is the
first beat of its class after the class's previous TLAST. The block keeps
one context per class, and each beat is handled in the context named by
its TID. The packet's queue is ``8 * TDEST + TID`` with TDEST of its first
beat. TDEST of later beats is ignored.

TKEEP must be all ones on every beat without TLAST. On a beat with TLAST
it must be contiguous from bit 0 and not zero, so the beat carries 1 to 64
bytes. Any other TKEEP is a TKEEP fault. A packet's length is 64 bytes for
every beat before its last plus the bytes of its last beat. Each context
latches MAX_LEN at its packet's first beat, and a beat that takes the
packet's length above that value makes it oversize. Packets are 1 to
MAX_LEN bytes.

A beat with TUSER and TLAST high is an abort beat. It carries no data, its
TKEEP and TDEST are ignored, and it cuts the packet of its class in
progress. TUSER is ignored on a beat without TLAST.

A packet's first beat is answered by admission (see Admission and
accounting): the packet is taken or dropped. A dropped packet writes no
cell and counts one in DROPPED of its class, and the rest of its beats, up
to and including its TLAST, are discarded. A taken packet counts one in
TAKEN of its class and is sent whole on its port unless it is cut (see
Cuts). A first beat that has a TKEEP fault, is oversize or is an abort
beat is not answered by admission. Such a beat, and a first beat that
admission cuts, counts only as a cut.

XOFF
----

``xoff[c]`` is high while lossless class ``c`` uses headroom, as set out
under Admission and accounting. The source must honour it as the bridge
does: at most 5 beats of class ``c`` may transfer at edges after the edge
that samples ``xoff[c]`` high, in the middle of a packet if need be, and
none after that until it samples ``xoff[c]`` low.

The block's own delay is 3 cycles. When the beat that first uses a
class's headroom transfers in cycle ``n``, ``xoff[c]`` is high in cycle
``n + 3``. Up to three more beats of the class (cycles ``n + 1`` to
``n + 3``) and then the source's five can still arrive, so at most 9
cells of headroom are used after a crossing, the crossing beat's own cell
included (``PAL_TM_HEADROOM_MIN``).

Port masters
------------

Each port is an AXI4-Stream master to one MAC. A packet leaves whole, its
beats in order, as ``ceil(length / 8)`` beats with TLAST on the last. A
port carries 25.6 Gb/s, above a 25GbE MAC's data rate, and the MAC paces
it with ``m_axis_tready``.

Once a packet's first beat is presented, ``m_axis_tvalid`` of its port
stays high in every cycle until the packet's last beat transfers, because
a MAC cannot take a gap inside a frame. Between packets
``m_axis_tvalid`` may be low for any number of cycles. While
``m_axis_tvalid`` is high and ``m_axis_tready`` low, the beat is held
unchanged. Packets on one port never interleave. This no-gap rule rests on
the buffer's write-run bound and has the one limit stated under Buffer and
port timing.

Pause
-----

``pause[8p+c]`` high stops class ``c`` from starting a new packet on port
``p``. A packet already chosen or started finishes. The scheduler
registers ``pause`` and samples the register when it chooses a packet.
No packet of class ``c`` starts on port ``p`` later than 32 cycles after
the edge that samples ``pause[8p+c]`` high, while ``m_axis_tready[p]`` is
high. Each cycle with ``m_axis_tready[p]`` low in that time adds one cycle
to the bound. Buffer and port timing gives the derivation.

Admission and accounting
------------------------

Admission answers every beat that the ingress takes, one cycle after the
beat's stage 1, so the answer for a beat that transfers in cycle ``n`` is
given in cycle ``n + 2``. A first beat is taken or dropped. Every beat of a
taken packet, the first included, is charged one cell, or the packet is
cut. A cell stays charged to its owner until it is freed: when its read
returns on a port, or when the discard walker frees it after a cut.

Counts
~~~~~~

A lossless class (its bit set in LOSSLESS) is accounted per class over
all ports. A lossy class is accounted per queue.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Count
     - Meaning
   * - ``MU[c]``, ``SU[c]``, ``HU[c]``
     - Cells of lossless class ``c`` charged to its minimum, to the shared
       pool and to its headroom.
   * - ``QM[q]``, ``QS[q]``
     - Cells of lossy queue ``q`` charged to its minimum and to the shared
       pool.
   * - ``SHARED_USED``
     - The sum of every ``SU`` and ``QS`` (POOL.SHARED_USED).
   * - ``FREE_SHARED``
     - SHARED minus SHARED_USED, or 0 when SHARED_USED is larger.
   * - ``T[c]``
     - The dynamic threshold of class ``c``: FREE_SHARED times
       ``2^(A - 6)``, rounded down, where ``A`` is ALPHA[c], or 9 for codes
       above 9. ALPHA is thus 1/64 (code 0) to 8 (code 9).

An answer in cycle ``n`` sees the counts at the start of that cycle: every
charge and free of earlier cycles and none of cycle ``n``. The threshold
is the exception. ``T[c]`` may come from FREE_SHARED of cycle ``n``,
``n - 1`` or ``n - 2`` (``PAL_TM_THRESH_AGE``), because the block
registers it. A reference model must accept an answer that the rules give
with any of those three values, and must take the counts as exact.

Rules
~~~~~

A beat of lossless class ``c`` is charged to the first of these that
applies:

#. ``MU[c] < MIN[c]``: the minimum.
#. ``SHARED_USED < SHARED`` and ``SU[c] < T[c]``: the shared pool.
#. ``HU[c] < HEADROOM[c]``: the headroom. ``xoff[c]`` is set at the end of
   the cycle.
#. Otherwise the packet is cut as an overrun.

A lossless packet is never dropped at its first beat while CTRL.ENABLE is
high.

The first beat of lossy queue ``q`` of class ``c`` is taken when
``QM[q] < MIN[c]`` or ``QS[q] < T[c]``, and dropped otherwise. Every beat
of a taken lossy packet, the first included, is charged to the first of
these that applies:

#. ``QM[q] < MIN[c]``: the minimum.
#. ``SHARED_USED < SHARED``: the shared pool, whatever the threshold,
   because packets are whole.
#. Otherwise the packet is cut (LOSSY_CUT).

While CTRL.ENABLE is low, every first beat is dropped. A beat that would
be charged while the buffer has no free cell cuts its packet, as an
overrun for a lossless class and as a lossy cut otherwise. This happens
only when the register rules below are broken.

A freed cell of lossless class ``c`` returns to ``HU[c]`` if it is not
zero, otherwise to ``SU[c]`` if it is not zero, otherwise to ``MU[c]``. A
freed cell of lossy queue ``q`` returns to ``QS[q]`` if it is not zero,
otherwise to ``QM[q]``. Up to three frees and one charge can meet on one
class in one cycle, and all of them apply.

``xoff[c]`` is cleared at the end of a cycle with no charge to the class's
headroom in which, after that cycle's charge and frees, ``HU[c]`` is zero
and either ``SU[c]`` is zero or ``SU[c] + XON_DELTA[c] <= T[c]``, with
``T[c]`` as for an answer. It stays high otherwise. A class that LOSSLESS makes lossy has ``xoff`` low.

Register rules
~~~~~~~~~~~~~~

Three rules keep the lossless classes lossless and the allocator supplied.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Setting
     - Rule
   * - SHARED
     - At most 4,096 - 72 - the sum over lossless classes of MIN and
       HEADROOM - 8 times the sum over lossy classes of MIN. 72 is the
       cells held empty ahead of writes (``PAL_TM_RESERVED``).
   * - MIN of a lossless class
     - At least one MAX_LEN packet, ``ceil(MAX_LEN / 64)`` cells (144 at
       9,216 bytes). The source can stop a class in the middle of a
       packet, and that packet's cells cannot leave until it is complete,
       so a class must be able to finish one packet from its minimum.
   * - HEADROOM of a lossless class
     - At least 9 cells: the crossing cell, the 3 beats of the block's own
       XOFF delay and the source's 5.

The reset values keep the rules, with SHARED at exactly what they leave
(2,808). While the rules hold and the source honours XOFF, no lossless
packet is cut or dropped, and no charge finds the buffer without a free
cell.

LOSSLESS may be changed only while CTRL.ENABLE is low and the buffer is
empty (every CLASS_USE and POOL.SHARED_USED zero and no packet in
progress). Every other setting may be written under traffic and is used
from the next cycle, except MAX_LEN, which a packet latches at its first
beat. A MIN or HEADROOM lowered below its current use leaves the counts as
they are, and frees bring them down in the order above.

Cuts
----

A packet is cut when one of its beats finds no cell it may use or breaks a
rule. The beat that cuts writes no data. The packet's first cell stays as
its queue's empty tail, the cell its next beat would have filled is freed
one cycle after the cut, its other cells go to the discard walker, which
frees them, and the class discards its beats up to and including the next
TLAST (none when the cutting beat has TLAST). Nothing cut is ever sent.
The cells of a cut packet stay charged until the walker frees them. A
packet is counted once, by the cause of the beat that cut it.

.. list-table::
   :header-rows: 1
   :widths: 16 46 14 12

   * - Cause
     - Cut when
     - Counter
     - Interrupt
   * - Abort
     - An abort beat arrives for a class with a packet in progress. An
       abort beat of a class with no packet in progress counts here too and
       does nothing else. One that ends a discard is not counted.
     - ABORT
     - no
   * - Oversize
     - A beat takes the packet's length above its latched MAX_LEN.
     - OVERSIZE
     - OVERSIZE
   * - TKEEP fault
     - A beat's TKEEP breaks the rule of Ingress.
     - KEEP_FAULT
     - KEEP_FAULT
   * - Lossy cut
     - A beat of a lossy packet is over its queue's minimum with the
       shared pool used up.
     - LOSSY_CUT
     - no
   * - Overrun
     - A beat of a lossless packet finds its class's headroom used up.
       This means that the source ignored XOFF or the registers break the
       rules.
     - OVERRUN
     - OVERRUN

Scheduler
---------

Each port has its own scheduler over its eight queues. A queue is a
candidate when it holds a complete packet, its class is not paused on the
port (in the registered ``pause``), and its shaper has tokens. A port whose
own shaper has no tokens chooses nothing.

Strict-priority classes (bit set in SP) go first: the highest candidate SP
class is chosen. Otherwise the candidates of the other classes share the
port by deficit round robin. Each port keeps a deficit per class and a
pointer to the class being served.

#. If the class at the pointer is a candidate with a deficit above zero,
   it is chosen again.
#. Otherwise the next candidate after the pointer, in increasing class
   order with wrap, with a deficit above zero is chosen, and the pointer
   moves to it.
#. If no candidate has a deficit above zero, every DWRR candidate's
   deficit grows by its class's QUANTUM, and rules 1 and 2 pick from the
   grown deficits in the same cycle. Only when none of those is above zero
   either is the choice made again in the next cycle, so a QUANTUM far
   below the packet sizes can delay a choice by several cycles.

A class whose queue holds no complete packet has its deficit cleared to
zero, whatever its sign, so a class that has emptied starts afresh and an
idle block chooses a packet without waiting on refills. A packet's length is known only as
its cells are read, so deficits and tokens are charged by the bytes read:
64 bytes for every cell but a last, and the last cell's byte count. The
charge is made in the cycle the cell's read returns. A queue can start a
packet while its deficit is above zero, and deficits and tokens can go
below zero. A choice sees the charges of every cell that returned before
the cycle in which its candidates are formed.

Every queue and every port has a token bucket with a RATE and a BURST.
Every 64 cycles from reset, each bucket gains RATE / 16 bytes, up to BURST
bytes. RATE is therefore in units of 3.125 Mb/s, and 8,192 is the port's
full 25.6 Gb/s. A bucket has tokens while it is above zero. A RATE of zero
means unshaped: the bucket is held full and never charged.

Each port forms a proposal, the queue it would start next, in every
cycle, from the candidates of the cycle before. The queue whose packet the
port is reading counts as a candidate only if it holds a second complete
packet. A port with no packet in progress commits its proposal while its
output FIFO holds fewer than 3 cells. A port whose packet's last cell
returns in a cycle has no packet in progress from the next cycle. A
commit in cycle X uses candidates formed in cycle X - 2, from ``pause`` as
sampled at edge X - 3. A commit is never undone: a packet once chosen is
sent even if its class is paused or its shaper runs dry before its first
beat.

Order
-----

Every packet that is taken and not cut is sent exactly once, whole and
unchanged, on its port. Packets of one queue leave in the order they
arrived. Packets on one port never interleave, and their order between
queues is the scheduler's. Nothing orders packets on different ports, so a
test must accept any order between ports.

Buffer and port timing
----------------------

The buffer holds 4,096 cells in 16 banks of 256 rows, each bank a
single-port RAM. The block writes one cell and reads up to two cells per
cycle, always in three different banks. A write is never delayed: the
bank of each write is fixed one beat earlier, and reads avoid it.

Write runs
~~~~~~~~~~

Every queue holds one empty cell at its tail and every open packet holds
the cell its next beat will fill, so up to 72 cells are reserved for
writes. The allocator takes one free cell per cycle, from the next bank in
round-robin order that has a free cell, holds fewer than 5 reserved cells
(``PAL_TM_ALLOC_CAP``) and is not the bank written in that cycle. It drops
the last condition when no bank meets the others, and then the cap, so
that no packet is cut while the buffer has a free cell.

A run of writes to one bank on consecutive cycles is no longer than the
reserved cells that the bank held when the run began, as long as some
other bank below the cap has a free cell in every cycle of the run. That
is at most 5 cycles (``PAL_TM_WRITE_RUN``). At least two banks are always
below the cap, because 72 reserved cells do not fill 15 banks of 5, so the
condition fails only when a bank below the cap has all 256 of its cells in
use. The written bank can then be refilled during its own run, and the run
has no bound. When no bank below the cap has a free cell, the allocator
takes cells past the cap, and the bank it takes them from holds more than
5 reserved cells until they are written, so its later runs can be as long
as that. Both states need a nearly full buffer with a whole bank in use.
In them a port can see a gap inside a frame, and the no-gap rule does not
hold.

Read delay
~~~~~~~~~~

A port reads its packet one cell at a time, because each read needs the
side field of the one before. A read returns two cycles after its request,
and the next read of the port can be granted from the cycle after it
returns, so a port reads at most one cell every four cycles. Ports in the middle of a
packet that hold fewer than 16 beats (low ports) are served first, two
reads per cycle. A low port's read waits at most 5 cycles for writes to
its bank and at most 4 cycles behind the seven other ports, so the read
engine's worst delay W is 9 cycles. This is a design figure. Several low
ports that need one bank in the same cycles can exceed it, and the
top-level tests check the no-gap rule on every port.

Port FIFO and start rule
~~~~~~~~~~~~~~~~~~~~~~~~

Each port holds up to 4 cells (``PAL_TM_OUT_CELLS``), counting its read in
flight. A packet's first beat is presented when the port holds the
packet's last cell, or holds one of its cells and either a second cell or
the read of its next cell in flight.

* No gap. At the start the second cell returns within 2 cycles, and the
  third cell's read can be granted a cycle later. After a delay W, the
  third cell is held 7 + W cycles after the start decision, and it is
  needed 16 cycles after it. The rule covers W up to 9, and W is 9. Each
  later cell adds 8 beats of time and 4 cycles of read turnaround, so the
  delays of a packet's reads from its third on may add up to 9 cycles plus
  4 for every read after the third (13 for the third and fourth
  together). Two
  reads in a row that each wait 9 cycles exceed that and leave a gap,
  which the port output's unit test ``tmunit-out_late`` shows. The read
  engine serves low ports first, so a port's delays that long do not come
  in a row unless write runs are aimed at consecutive cells of one port
  while every other port is low, and no test has reached that.
* Pause. A port commits only while it holds fewer than 3 cells, so at
  most 16 beats are ahead of a new packet. The last packet of a class that
  can be committed after its pause is sampled high at edge P is committed
  in cycle P + 2, and presents its first beat at most 7 + 2W cycles after
  P (25 at W = 9), or after the 16 beats ahead of it. Both are within 32.
* Latency. With nothing else in the block, a packet's first port beat is
  in cycle 11 or 12 after its last ingress beat (see Latency), within 12.

Latency
-------

With the block otherwise idle, the port's FIFO empty, the class not
paused and the shapers holding tokens, the first beat of a one-cell packet
(1 to 64 bytes) is presented on its port 11 cycles after its last ingress
beat: the beat transfers at edge ``n`` and the port's first beat is
sampled, with ``m_axis_tvalid`` high, at edge ``n + 11``. A longer packet
starts one cycle later, at edge ``n + 12``, because the start rule waits
for the read of its second cell, which is requested in the cycle after
the first cell returns. The target is at most 12 cycles, for packets of 60
to 9,216 bytes.

Registers
---------

The register block is an APB slave with a 12-bit byte address and 32-bit
data. ``pready`` is high in every cycle out of reset, so an access takes a
setup cycle and one access cycle. An address that is not in the tables
below, including one with ``paddr[1:0]`` not zero, returns ``pslverr``
high and read data zero, and a write to it changes nothing. A write to a
read-only register or field is ignored without an error. Bits not named in
a register read as zero. Every field keeps the low bits of the written
value that fit its width, except where a clamp is named.

A write takes effect at the clock edge that ends its access phase, and the
hardware uses the new value from the next cycle on. A read returns the
value at the start or at the end of the setup cycle, which is free.

Control and settings
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 14 20 10 8 40

   * - Address
     - Name
     - Fields
     - Reset
     - Access
     - Notes
   * - 0x000
     - CTRL
     - 0 ENABLE
     - 1
     - RW
     - While ENABLE is low, every first beat is dropped. Packets in
       progress and queued packets are finished.
   * - 0x004
     - STATUS
     - 7:0 XOFF
     - 0
     - RO
     - The ``xoff`` outputs.
   * - 0x008
     - IRQ_STATUS
     - 0 OVERRUN, 1 KEEP_FAULT, 2 OVERSIZE
     - 0
     - W1C
     - Set by a cut of that cause. Write one to clear a bit.
   * - 0x00C
     - IRQ_ENABLE
     - 2:0, as IRQ_STATUS
     - 0
     - RW
     -
   * - 0x010
     - SHARED
     - 12:0
     - 2808
     - RW
     - Cells of the shared pool. See Register rules.
   * - 0x014
     - MAX_LEN
     - 13:0
     - 9216
     - RW
     - Longest packet in bytes. A written value above 9,216 becomes 9,216
       and 0 becomes 1, comparing the whole written value.
   * - 0x018
     - LOSSLESS
     - 7:0
     - 0x3F
     - RW
     - Bit ``c`` makes class ``c`` lossless. Change it only while ENABLE is
       low and the buffer is empty.
   * - 0x01C
     - SP
     - 7:0
     - 0x00
     - RW
     - Bit ``c`` gives class ``c`` strict priority on every port.
   * - 0x020
     - POOL
     - 12:0 FREE, 28:16 SHARED_USED
     - 4032, 0
     - RO
     - Free cells in the buffer's bitmaps, and SHARED_USED. Out of
       reset only the 64 queue tails are in use.
   * - 0x030
     - QUEUE_SEL
     - 5:0
     - 0
     - RW
     - The queue that QUEUE_RATE, QUEUE_BURST, QUEUE_CELLS and QUEUE_BYTES
       show.
   * - 0x034
     - QUEUE_RATE
     - 15:0
     - 0
     - RW
     - Shaper RATE of the selected queue.
   * - 0x038
     - QUEUE_BURST
     - 15:0
     - 9216
     - RW
     - Shaper BURST of the selected queue, in bytes.
   * - 0x03C
     - QUEUE_CELLS
     - 12:0 CELLS, 28:16 PACKETS
     - 0
     - RO
     - Cells and complete packets held by the selected queue.
   * - 0x040
     - QUEUE_BYTES
     - 18:0
     - 0
     - RO
     - Bytes held by the selected queue in complete packets.
   * - 0x080 + 4c
     - MIN[c]
     - 12:0
     - 144 (c < 6), 16
     - RW
     - Reserved minimum in cells: of the class when lossless, of each of
       its queues when lossy.
   * - 0x0A0 + 4c
     - ALPHA[c]
     - 3:0
     - 6
     - RW
     - Threshold code. ALPHA is ``2^(code - 6)``, and codes above 9 act
       as 9.
   * - 0x0C0 + 4c
     - HEADROOM[c]
     - 12:0
     - 16
     - RW
     - Headroom in cells of a lossless class.
   * - 0x0E0 + 4c
     - XON_DELTA[c]
     - 12:0
     - 16
     - RW
     - Cells below the threshold at which XOFF may drop.
   * - 0x100 + 4c
     - QUANTUM[c]
     - 15:0
     - 2048
     - RW
     - DWRR quantum in bytes. Must not be zero.
   * - 0x120 + 4c
     - CLASS_USE[c]
     - 12:0 CELLS, 28:16 HEADROOM
     - 0
     - RO
     - Cells charged to the class over all ports, and of those the
       headroom cells (zero for a lossy class).
   * - 0x140 + 4p
     - PORT_RATE[p]
     - 15:0
     - 0
     - RW
     - Shaper RATE of port ``p``.
   * - 0x160 + 4p
     - PORT_BURST[p]
     - 15:0
     - 9216
     - RW
     - Shaper BURST of port ``p``, in bytes.

A write of QUEUE_RATE or QUEUE_BURST acts on the queue that QUEUE_SEL
holds in the cycle of the access. The read values of the window follow
QUEUE_SEL one cycle late, so a read in the access right after a write of
QUEUE_SEL may show the queue selected before. Leave one idle cycle between
them.

Counters
~~~~~~~~

Every counter is a 32-bit register, reset to zero. It counts up by the
number of events in a cycle and wraps modulo 2^32. A write of any value
clears it. When a write and an increment fall in the same cycle, the
counter holds that increment afterwards.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Address
     - Name
     - Counts
   * - 0x200 + 4c
     - TAKEN[c]
     - Packets of class ``c`` taken at their first beat, including those
       cut at a later beat.
   * - 0x220 + 4c
     - DROPPED[c]
     - Packets of class ``c`` dropped at their first beat.
   * - 0x240 + 4p
     - SENT_PKTS[p]
     - Packets whose last beat transferred on port ``p``.
   * - 0x260 + 4p
     - SENT_BYTES[p]
     - Bytes transferred on port ``p``, counted per beat.
   * - 0x280
     - ABORT
     - Packets cut by an abort beat, and abort beats with no packet in
       progress.
   * - 0x284
     - OVERSIZE
     - Packets cut as oversize.
   * - 0x288
     - KEEP_FAULT
     - Packets cut by a TKEEP fault.
   * - 0x28C
     - LOSSY_CUT
     - Lossy packets cut for want of a cell.
   * - 0x290
     - OVERRUN
     - Lossless packets cut for want of a cell.
   * - 0x294
     - RESET_DROP
     - Discards after reset that ended at a TLAST, one per class at most
       after each reset.

Interrupt
~~~~~~~~~

``irq`` is driven from a flip-flop and is high in exactly the cycles in
which some bit is set in both IRQ_STATUS and IRQ_ENABLE. A status bit is
set at the edge that ends the cycle in which its cut is counted, so
``irq`` rises in the next cycle when the bit is enabled. A hardware set
wins over a write-one-to-clear of the same bit in the same cycle.

Reset
-----

``rst_n`` low resets the whole block at once. While it is low, and at the
first rising edge of ``clk`` at which it is high (E1), no port accepts or
offers a transfer: ``s_axis_tready``, every ``m_axis_tvalid``, ``xoff``,
``pready`` and ``irq`` are low.

After reset the buffer is empty, every register holds its reset value and
every counter is zero. Every class context is discarding: it discards its
class's beats up to and including the next TLAST, and counts one in
RESET_DROP when that TLAST arrives. The first packet of every class after
a reset is therefore lost, whether or not the source was in the middle of
it, because the block cannot tell. This keeps a source that held a beat
of a half-sent packet through the reset, as AXI4-Stream requires, from
turning the rest of that packet into a new one.

A reset in the middle of a frame on a port ends that frame without its
last beat: ``m_axis_tvalid`` falls with the reset. The MAC would send the
part it has as a frame with a valid FCS, so the MACs' transmit paths must
be reset together with the block. After reset each port starts with the
first beat of a whole packet.

An access in the first cycle after reset sees that state:

* an APB access whose setup cycle ends at E1 completes at the next edge,
  reads reset values, and a write in it takes effect;
* a beat presented at E1 is not taken, and it transfers at the next edge,
  where its context discards it;
* ``pause`` is sampled from E1 on.

Collisions
----------

Where two requests meet on one queue, cell, bank or register in one
cycle, the outcome is as follows. Where the order is free, a test must
accept either order.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Meeting
     - Outcome
   * - A last beat of a packet and the next packet's first beat on the
       same queue in consecutive cycles
     - The two packets get distinct cells and both are sent in order.
   * - An enqueue and the return of a packet's last read on one queue
     - Both apply. The packet count is unchanged and the head moves to
       the next packet.
   * - A port's last read returns while its queue holds another packet
     - The port's next commit, one cycle later at the earliest, can take
       that queue again, and reads the next packet from its first cell.
       The finished packet is never sent twice.
   * - A pause raised in the two cycles before its class is committed
     - The commit stands and the packet is sent.
   * - Two reads and the write on one bank
     - Never granted. The write goes ahead and the reads wait.
   * - A free and a take of one cell
     - Never. A cell freed in cycle t is offered from cycle t + 2.
   * - A charge and frees on one class or queue
     - All apply at the end of the cycle. The answer of that cycle sees
       none of them.
   * - A charge into headroom and the XON condition in one cycle
     - ``xoff`` stays high.
   * - An abort beat while its class discards a dropped or cut packet
     - The discard ends and nothing is counted.
   * - An abort beat that ends a reset discard
     - The discard ends and RESET_DROP counts one.
   * - Beats of different classes in consecutive cycles
     - Each is handled in its own context. The order between classes is
       free.
   * - APB write and hardware increment of a counter
     - The counter holds the increment after the write.
   * - APB write-one-to-clear and hardware set of an interrupt bit
     - The bit stays set.
   * - APB write and hardware use of a register
     - The hardware uses the new value from the next cycle on.
