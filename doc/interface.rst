Interface
=========

``pal_bridge`` joins one die to one die-to-die link. Packets from the die
enter on a 512-bit AXI4-Stream slave as 64-byte cells, travel over the link
as 256-byte flits, and leave the far bridge on its AXI4-Stream master. This
document gives everything that can be seen at the ports and registers of
one bridge, and the rules that two bridges follow on the link. You can
write a reference model and its tests from it without the RTL.

All widths and constants named here (``PAL_...``) are defined in
``rtl/include/pal_params.vh``, ``pal_flit.vh`` and ``pal_regs.vh``.

Ports
-----

There is one clock (``clk``, 400 MHz, shared with the PHY's parallel
interface) and one active-low asynchronous reset. Every output is driven
from a flip-flop, and every input is sampled at the rising edge of
``clk``. A transfer on a valid and ready pair happens at a rising edge at
which both are high.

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
     - Clock for the whole bridge and the PHY interface.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low. Its rising edge must not coincide
       with a rising edge of ``clk``.
   * - ``s_axis_tvalid``
     - in
     - 1
     - Ingress beat valid. One beat is one 64-byte cell.
   * - ``s_axis_tready``
     - out
     - 1
     - Ingress ready. Low in reset.
   * - ``s_axis_tdata``
     - in
     - 512
     - Cell bytes, byte ``i`` on bits ``[8i+7:8i]``.
   * - ``s_axis_tid``
     - in
     - 3
     - Traffic class. Classes 0 to 5 are lossless, 6 and 7 best-effort.
   * - ``s_axis_tlast``
     - in
     - 1
     - The beat is the last cell of its packet.
   * - ``die_credit_valid``
     - out
     - 1
     - One ingress credit (one cell) for class ``die_credit_class``.
       At most one per cycle, classes 0 to 5 only. Low in reset.
   * - ``die_credit_class``
     - out
     - 3
     - Class of the credit.
   * - ``m_axis_tvalid``
     - out
     - 1
     - Egress beat valid. Low in reset.
   * - ``m_axis_tready``
     - in
     - 1
     - Egress ready from the die.
   * - ``m_axis_tdata``
     - out
     - 512
     - Cell bytes, as on ingress. Zero in an abort beat.
   * - ``m_axis_tid``
     - out
     - 3
     - Class of the beat.
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of a packet, or an abort beat.
   * - ``m_axis_tuser``
     - out
     - 1
     - High only in an abort beat.
   * - ``m_xoff``
     - in
     - 8
     - Per-class stop request from the die, bit ``c`` for class ``c``. A
       level, sampled every cycle.
   * - ``phy_tx_valid``
     - out
     - 1
     - Transmit beat valid. Low in reset and whenever no flit is sent.
   * - ``phy_tx_flit_start``
     - out
     - 1
     - Marks beat 0 of a flit.
   * - ``phy_tx_data``
     - out
     - 512
     - Flit beat ``b`` carries flit bytes ``64b`` to ``64b+63``, byte ``i``
       of the beat on bits ``[8i+7:8i]``.
   * - ``phy_rx_valid``
     - in
     - 1
     - Receive beat valid.
   * - ``phy_rx_flit_start``
     - in
     - 1
     - Marks beat 0 of a received flit.
   * - ``phy_rx_data``
     - in
     - 512
     - Receive beat, laid out as ``phy_tx_data``.
   * - ``phy_link_up``
     - in
     - 1
     - The PHY carries beats in both directions. A level.
   * - ``phy_retrain_req``
     - out
     - 1
     - Retrain request. Low in reset.
   * - ``phy_retrain_ack``
     - in
     - 1
     - Retrain acknowledge from the PHY.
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

Cells and packets
-----------------

A packet is a whole number of 64-byte cells, and the stream has no TKEEP.
On ingress each beat is one cell. Beats of different classes may
interleave in any order, and within a class a packet's beats are
contiguous because ``s_axis_tid`` is the class. On egress the bridge
delivers each cell as one beat with the same 64 bytes, ``m_axis_tid`` set to
the class and ``m_axis_tlast`` set on the last cell of the packet.

Inside a flit a cell is four 16-byte slots. Slot ``k`` of a cell is cell
bytes ``16k`` to ``16k+15``. Each class has one slot stream: the slots of
its cells in the order the cells were admitted.

Ingress
-------

Die credits
~~~~~~~~~~~

Classes 0 to 5 are lossless and credit-controlled. The bridge issues at
most one credit per cycle on ``die_credit_valid`` with
``die_credit_class``, and one credit allows the die one beat (one cell) of
that class. A class qualifies for a credit while its outstanding die
credits (issued and not yet used by a beat) are below CREDIT_CAP and a
grant of one cell passes the admission rule below. Qualifying classes are
served round robin. Classes 6 and 7 get no credits. A credit is
outstanding from the edge at which ``die_credit_valid`` is sampled with it,
so a beat that transfers at that edge uses it. For the CREDIT_CAP test
alone, a credit counts from its grant, one cycle before the die samples
it.

A lossless beat that arrives with no outstanding credit for its class is
accepted while a one-cell grant for it would keep the committed total at
or below 2,048 (or, for a class below its MIN, the sum of usage at or
below 2,048), and it counts CREDIT_ERR and sets IRQ_STATUS.CREDIT_ERR.
The alpha test does not apply to it. Otherwise it waits until such a
grant passes. When the MIN settings of the other classes fill the pool, no
such grant can pass, and the ingress stays blocked until MIN is lowered or
the bridge is reset. A free cell that backs another class's credits or reserved
minimum is therefore never taken by a beat without credit, so a credited
beat always finds its cell, although it can wait behind such a beat.

A beat that waits (a lossless beat without credit that finds no room, or
a best-effort first beat) is not held on the port. It transfers into the
two-beat ingress buffer, one more beat can transfer behind it, and
``s_axis_tready`` then stays low until the waiting beat is admitted. Every
later beat, credited or not, waits behind it.

Admission rule
~~~~~~~~~~~~~~

For each class ``c`` the bridge keeps ``U[c]``: the cells the class holds
(queued, in the packer's carry, or held by unacked flits), plus its
outstanding die credits, plus the unused part of a best-effort
reservation. From these:

* committed = the sum over the eight classes of ``max(U[c], MIN[c])``;
* ``F = 2048 - committed``, the free part of the shared pool;
* alpha[c] = 2^(ALPHA[c] - 3).

A grant of ``g`` cells to class ``c`` (``g = 1`` for a die credit,
``g = BE_MAX`` for a best-effort reservation) is made as follows:

* when ``U[c] + g <= MIN[c]``, it is granted if the sum of all ``U`` plus
  ``g`` is at most 2,048;
* otherwise it is granted if committed after the grant is at most 2,048
  and ``max(U[c] - MIN[c], 0) < alpha[c] * F``, with ``U`` and ``F`` taken
  before the grant.

At most one grant is made per cycle, and committed and the sum of ``U``
are exact in every cycle. A cell free reaches the accounting one cycle
after it arrives and is applied to ``U``, committed and the sum of ``U``
together in that cycle. A write of CREDIT_CAP limits die credits from
the cycle after it arrives, and the alpha test uses a write of ALPHA
from the second cycle after it arrives. A write of MIN reaches the
accounting one cycle after it arrives and is applied to committed one
cycle later, and its class takes no grant in either of these two cycles.
A grant therefore sees every grant before it, every free and ALPHA or
CREDIT_CAP write of the cycles before the last one, and every MIN write
of the cycles before the last two. A MIN change is applied to one class
per cycle. Because a delayed free only withholds room, no grant is ever
made that the exact rule would refuse. A raised MIN never takes cells that other
classes hold. It takes effect as shared cells drain, because a class
within its minimum needs only the sum of ``U`` to stay within 2,048. A
credited lossless beat always finds a free cell, although it can wait
behind a beat that waits for room (Die credits).

``die_credit_valid`` is registered. A credit sampled at edge E was granted
in the cycle that ends at edge E - 1, and the delays above count to that
cycle.

Best-effort packets
~~~~~~~~~~~~~~~~~~~

A packet of class 6 or 7 is judged at its first beat. It is admitted when
a reservation of BE_MAX cells is granted. Each admitted cell draws one
from the reservation, and the remainder is returned at the TLAST beat. A
packet that is not granted is discarded beat by beat with
``s_axis_tready`` high and counted once in BE_DROP. A packet longer than
BE_MAX cells is cut: its BE_MAX-th cell is stored with its end-of-packet
bit set, the rest of its beats are discarded with ``s_axis_tready`` high,
and the packet is counted once in OVERSIZE. A packet is cut at the BE_MAX
that its reservation used at its first beat, and a write of BE_MAX applies
from the next first beat.

The die credit and the best-effort reservation share the one grant per
cycle. Which of the two goes first in a cycle is free, and the loser
waits. A best-effort first beat that waits does so in the ingress buffer,
as described under Die credits.

Ingress ready
~~~~~~~~~~~~~

``s_axis_tready`` can be low for a cycle at any time, because the packer's
read of the transmit store wins a bank conflict and the ingress write
waits. It is also low in reset, and once one more beat has transferred
behind a beat that waits (a best-effort first beat waiting for its grant,
or a lossless beat without credit that finds no free cell), until that
beat is admitted.
Cells are admitted whatever the link state, and they wait in their class
queue until the link is ACTIVE.

Ingress latency
~~~~~~~~~~~~~~~

With the link ACTIVE, the window open, far-end credit available and
nothing else queued or on the wire, the first PHY beat of the flit that
carries a cell leaves at most 12 cycles after the cell's ingress beat. The
count runs from the edge at which the ingress beat transfers to the edge
at which ``phy_tx_flit_start`` of that flit is sampled. A lone cell is not
held back to fill a flit.

Egress
------

The receive buffer keeps one queue per class. The egress scheduler serves
classes round robin, packet by packet. A class that stalls in the middle
of a packet, because its XOFF is high or its next cell has not arrived,
gives up its turn, so packets of different classes can interleave beat by
beat. Within a class, cells leave in the order they were received. The
order between classes is otherwise free.

``m_axis_tvalid`` and the beat stay stable until the die takes the beat
with ``m_axis_tready``, as AXI4-Stream requires. A cell is freed when it is
read from the receive store for egress, which is before its beat leaves the
port. At most ``PAL_XOFF_BEATS`` (5) cells of a class are read and not yet
taken by the die at any time. Each cell freed adds one to the class's
released total, which returns as far-end credit.

With the other classes idle, a class with cells queued leaves at one beat
per cycle while ``m_axis_tready`` is high and its XOFF is low. It misses a
cycle only when a cell write takes the bank of its next read (see
Collisions). The port therefore runs at full rate with one class loaded
as well as with several.

XOFF
~~~~

``m_xoff[c]`` stops class ``c``. Once it is sampled high at an edge, at
most ``PAL_XOFF_BEATS`` (5) beats of class ``c`` transfer at later edges
until it is sampled low again, however long ``m_axis_tready`` stays low.
The bound is in beats because beats already read from the store cannot be
withdrawn, and the die must be able to take that many beats of every
class after it raises XOFF. The other classes continue. An abort beat
counts as a beat of its class in this bound. No abort beat owed by a
flush after XOFF was sampled high leaves while XOFF stays high, but one
owed before may already be on its way and leave among the five.

Abort beat
~~~~~~~~~~

A flush closes every packet left open at egress with an abort beat:
``m_axis_tvalid`` with ``m_axis_tlast`` 1, ``m_axis_tuser`` 1,
``m_axis_tdata`` zero and ``m_axis_tid`` the class. Each class keeps an
abort-pending bit, and its abort beat leaves as soon as its XOFF is low,
before any new packet of that class. Up to ``PAL_XOFF_BEATS`` cells of a
class that were read from the receive store before the flush still leave,
and the abort beat follows them when they leave a packet open. The link
handshake does not wait for abort beats, and an abort beat releases no
credit. Every other beat has
``m_axis_tuser`` low.

Egress latency
~~~~~~~~~~~~~~

With ``m_axis_tready`` high, XOFF low and nothing queued, the first cell
that completes in an accepted data flit is presented on ``m_axis_tvalid``
at most 14 cycles after the edge that samples the flit's last PHY beat.

PHY
---

The bridge drives a flit as four beats on consecutive cycles with
``phy_tx_valid`` high, and ``phy_tx_flit_start`` high on the first.
``phy_tx_valid`` is low between flits when nothing is sent. A flit starts
only while ``phy_link_up`` is high. Flits go out in DOWN, RETRAIN and
FAILED never, in INIT only as INIT and INIT_ACK, and in ACTIVE of every
kind. The one exception is a flit the packer took before a flush, which
still leaves whole, with its old fields, starting up to 6 cycles after the
edge that decides the flush.

The PHY ignores beats while ``phy_link_up`` is low, so a flit that is on
the wire when link-up falls is lost. When ``phy_link_up`` falls in ACTIVE,
``phy_tx_valid`` is low from the first edge that samples the fall, and the
bridge drops the flit on the wire and every flit it has committed but not
yet sent. None of their beats is sent after link-up, so a flit never
resumes mid-way. Each data flit among them is replayed whole from its
descriptor, in sequence order. A control flit among them is not sent
again. This holds whether or not the bridge asked for the retrain.

At a flit boundary the packer takes, in this order: an INIT or INIT_ACK
requested by link control; a ready data flit, replayed before new; a
normal control flit. A data flit that is ready therefore never waits
behind a normal control flit.

The receive side takes beats as described under Receive checks. A flit
that is cut short by a new ``phy_rx_flit_start``, a cycle with
``phy_rx_valid`` low, or a fall of ``phy_link_up`` is dropped and counted in
CRC_ERR.

Retrain handshake
~~~~~~~~~~~~~~~~~

#. The bridge stops starting data flits and, once the flit on the wire has
   ended, raises ``phy_retrain_req``. It enters RETRAIN. If
   ``phy_link_up`` falls while it waits for that flit, it enters RETRAIN
   at once and raises no request.
#. The PHY drops ``phy_link_up`` at both ends and raises
   ``phy_retrain_ack`` at the requesting end.
#. The bridge drops ``phy_retrain_req`` in the cycle after it samples
   ``phy_retrain_ack`` high, or after its first cycle if ``phy_link_up``
   was already low in it (below).
#. The PHY drops ``phy_retrain_ack`` when training ends, and raises
   ``phy_link_up`` at both ends no earlier than that.

``phy_link_up`` falls no later than ``phy_retrain_ack`` rises. It must
rise and fall at both ends in the same cycle, or at least so that no beat
reaches an end before that end has seen ``phy_link_up`` high. A bridge in
ACTIVE that sees ``phy_link_up`` fall enters RETRAIN in the next cycle,
whether or not it asked, and raises no request. Either end may request,
and a request from each end at once is one retrain. A request is raised
only from a cycle with ``phy_link_up`` high, but the link may fall, for the
other end's request, in the cycle in which it rises. A request whose first
cycle has ``phy_link_up`` low is withdrawn in the next cycle without
waiting for ``phy_retrain_ack``, because the training under way serves
it. The PHY must not start a second training for such a request, even
when it sees the request in the last cycle of a training.

Flit format
-----------

A flit is 256 bytes sent as four consecutive beats. Multi-byte fields are
little-endian.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bytes
     - Field
   * - 0 to 3
     - Header word
   * - 4 to 243
     - Fifteen payload slots, slot ``s`` at bytes ``4+16s`` to ``19+16s``
   * - 244 to 247
     - Credit field
   * - 248 to 251
     - CRC0, zlib ``crc32`` of bytes 0 to 127
   * - 252 to 255
     - CRC1, zlib ``crc32`` of bytes 128 to 247

Header word
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - Bits
     - Field
     - Meaning
   * - 9:0
     - SEQ
     - Data flit: its sequence number. Normal control flit: the number of
       the next data flit the sender will transmit. INIT and INIT_ACK: the
       sender's session tag.
   * - 19:10
     - ACK
     - Number of the last data flit the sender accepted in order (all ones
       when none has been accepted since reset or flush). INIT: zero.
       INIT_ACK: the peer tag being echoed.
   * - 20
     - NAK
     - The sender asks for a rewind to ACK + 1. Zero in INIT and INIT_ACK.
   * - 23:21
     - CLASS
     - Data flit: its class. Control flit: the subtype, 0 normal, 1 INIT,
       2 INIT_ACK (``PAL_CTRL_*``).
   * - 27:24
     - SLOTS
     - Number of payload slots, 1 to 15. Zero marks a control flit.
   * - 31:28
     - EOP
     - Bit ``i`` is set when the ``i``-th cell that completes in this flit
       is the last cell of its packet. Zero in a control flit.

Payload slots beyond SLOTS are sent as zero and ignored on receipt. The
slot stream of a class continues from one of its data flits to the next.
The first slot of a data flit follows the last slot of the previous data
flit of the same class, so a flit can start in the middle of a cell.

Credit field
~~~~~~~~~~~~

The credit field holds entry 0 in bits 15:0 and entry 1 in bits 31:16.

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - Bits
     - Field
     - Meaning
   * - 15
     - VALID
     - The entry carries a total. Both entries are valid in every data and
       normal control flit.
   * - 14:12
     - CLASS
     - Class of the total.
   * - 11:0
     - TOTAL
     - Cells of that class released by the sender's receive buffer since
       its last flush, modulo 4,096.

In INIT and INIT_ACK the credit field is zero except bit 0 of an INIT_ACK,
which is the sender-active bit.

CRC
~~~

Both CRCs are the CRC-32 of zlib (reflected polynomial ``0xEDB88320``,
preset all ones, final inversion), the value that Python's
``zlib.crc32`` returns. CRC0 covers bytes 0 to 127 and CRC1 covers bytes
128 to 247. Each is stored little-endian.

Worked example, a data flit with SEQ 5, ACK 3, NAK 0, class 2, four slots
and EOP mask ``0001`` (one whole cell that ends its packet). Byte ``4+k``
holds ``k`` for ``k`` from 0 to 63, and bytes 68 to 243 are zero. Entry 0
carries class 0 with total ``0x010``, and entry 1 carries class 2 with
total ``0x123``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Value
   * - Header word
     - ``0x14400C05`` (bytes 0 to 3: ``05 0c 40 14``)
   * - Credit field
     - ``0xA1238010`` (bytes 244 to 247: ``10 80 23 a1``)
   * - CRC0
     - ``0x0DD19B40`` (bytes 248 to 251: ``40 9b d1 0d``)
   * - CRC1
     - ``0x9709D227`` (bytes 252 to 255: ``27 d2 09 97``)

An INIT flit with tag 1 (header ``0x00200001``, all other bytes zero up to
byte 247) has CRC0 ``0xDA3B0340`` and CRC1 ``0x395D7A27``. These values were
computed with ``zlib.crc32``.

Flit kinds
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Kind
     - Header
   * - Data
     - SLOTS 1 to 15, CLASS the class, SEQ its number, ACK and NAK the
       sender's receive state, EOP as above. Credit field with two valid
       entries.
   * - Normal control
     - SLOTS 0, subtype 0, EOP 0, SEQ as above, ACK, NAK and credit field
       as in a data flit. It consumes no sequence number and is never
       replayed.
   * - INIT
     - SLOTS 0, subtype 1, SEQ the own tag, ACK 0, NAK 0, EOP 0, credit
       field 0.
   * - INIT_ACK
     - SLOTS 0, subtype 2, SEQ the own tag, ACK the echoed peer tag, NAK 0,
       EOP 0, credit field bit 0 the sender-active bit.

Receive checks
--------------

A received flit is four beats, starting at a beat with
``phy_rx_flit_start`` and ``phy_rx_valid`` high and continuing on the next
three cycles with ``phy_rx_valid`` high. A flit is cut short when a new
flit start arrives, ``phy_rx_valid`` is low or ``phy_link_up`` falls before
its fourth beat. A cut flit is dropped and counted in CRC_ERR.

The checks run in this order, and the first failure decides.

#. CRC0 and CRC1. A failure counts CRC_ERR and requests a NAK.
#. Type field. A flit with SLOTS 0 must have subtype 0, 1 or 2 and EOP 0,
   and an INIT or INIT_ACK must also have NAK 0. Otherwise the flit is
   impossible, which counts HDR_ERR and requests a NAK.
#. INIT and INIT_ACK stop here and go to link control (see Link
   bring-up). Their sequence, ack and credit fields are never checked
   against the link state.
#. Sequence classification of a normal flit (data or normal control),
   with ``d = (SEQ - expected) mod 1024``: ``d = 0`` is expected,
   ``d >= 896`` is behind (up to 128 behind), and any other value is ahead.
#. Field ranges, for every normal flit. The ACK must lie from
   ``oldest - 1`` to ``next - 1`` modulo 1024, where ``oldest`` is the
   oldest unacked number of the local sender and ``next`` its next new
   number (with nothing unacked, ``oldest = next`` and only ``next - 1`` is
   valid). Every valid credit entry with class ``c`` and total ``T`` must
   satisfy ``(T - R[c]) mod 4096 <= (S[c] - R[c]) mod 4096``, where
   ``S[c]`` is the cells the local sender has sent in class ``c`` and
   ``R[c]`` the last total it received. A failure counts HDR_ERR, requests
   a NAK, and nothing of the flit is used.
#. Payload checks, only for a data flit whose number is the expected one.
   Its class must equal the class of the partly received cell, if there
   is one. Its EOP mask must have no bit set at an index at or above the
   number of cells that complete in it. Its completing cells must fit its
   class's receive allocation (cells held plus completing cells at most
   RX_ALLOC). A failure counts HDR_ERR and requests a NAK.
#. Outcome. An expected data flit that passes is accepted: its slots go
   to the receive buffer and the expected number advances by one. A
   behind data flit is a duplicate and is dropped without a NAK (DUP). An
   ahead data flit is dropped (SEQ_ERR) and requests a NAK. A normal
   control flit that is ahead counts SEQ_ERR and requests a NAK. One that
   is behind or expected changes nothing in the sequence state.

The ACK, NAK and credit fields of every normal flit that passes steps 1,
2 and 5 are used, whatever its sequence outcome. The cells that complete
in a data flit number ``(p + SLOTS) div 4``, where ``p`` (0 to 3) is the
slots of the class's partly received cell before the flit. A data flit
that fails step 6 uses its fields all the same, because they passed step
5.

Outside ACTIVE the bridge counts CRC_ERR and HDR_ERR for steps 1 and 2,
hands INIT and INIT_ACK to link control, and drops every normal flit
without using it and without a NAK. No flit requests a NAK outside ACTIVE.

A flit whose last beat, or cut, is sampled within four cycles before the
bridge leaves ACTIVE may be judged in either state. A flit cut by a fall of
``phy_link_up`` is judged after the bridge has entered RETRAIN, or, after a
training of one or two cycles, after it is back in ACTIVE, and then it
requests a NAK.

NAK rule
~~~~~~~~

A NAK request is honoured only when the receiver is not already waiting
on one. After it has requested a NAK, the receiver requests none until it
accepts the expected data flit or the link comes back from a retrain, so
each error episode produces one NAK. The NAK flag then rides the next
flit that the bridge sends (data or normal control), with ACK equal to the
last accepted number. A NAK flit that is lost is covered by the replay
timer of the far sender.

Credits
-------

Every credit count is a running total modulo 4,096, so a lost or
corrupted flit loses no credit. For each class ``c`` the receive side
keeps its released total, the cells that its egress has read and freed
since the last flush. The transmit side keeps a ledger per class:

* ``S[c]``, cells sent (far-end credit taken), modulo 4,096;
* ``R[c]``, the last total received for ``c``;
* ``L[c]``, the credit limit, CREDIT_LIMIT sampled on entry to INIT.

The available far-end credit is ``L[c] - ((S[c] - R[c]) mod 4096)``,
clamped to the range 0 to ``L[c]``. A data flit takes one credit for each
new cell it carries. A cell whose first slots were sent in an earlier
flit took its credit then, so a flit that carries only the rest of that
cell needs no credit. You should program CREDIT_LIMIT of each class to the
peer's RX_ALLOC for that class.

Credit-field rotation
~~~~~~~~~~~~~~~~~~~~~

Entry 0 walks classes 0, 1, ... 7 in strict round robin, one step per
data or normal control flit whose first beat is sent, including one that a
link fall then cuts short, starting at class 0 after reset and after every
flush. A flit that a link fall drops before its first beat takes no
step. A beat is sent when the edge that ends its cycle samples
``phy_link_up`` high, so a first beat driven in the cycle whose edge
samples the fall is not sent. Entry 1 carries, among the classes other than entry 0's, the class
whose total changed longest ago without being sent in either entry, and
when none is pending, the class after entry 0's in the round robin. The
two entries therefore never name one class, and every total goes out
at least once in every eight normal flits.

Coalescing and refresh
~~~~~~~~~~~~~~~~~~~~~~

Acks and credit totals ride every data flit. When no data flit is ready,
the bridge sends a normal control flit in ACTIVE when one of these holds:

* a NAK is pending (at once);
* an ack advance, a duplicate or a changed total has waited COAL_BOUND
  cycles without a flit carrying it;
* no flit has carried the fields for REFRESH cycles.

A control flit never delays a ready data flit. With the link otherwise
idle, a changed total or ack therefore leaves within COAL_BOUND cycles
plus the packer latency (at most 12 cycles), plus 4 cycles for each
other total that became due before it and has not left yet. A flit
carries one chosen total beside the rotating entry 0, and normal control
flits leave 4 cycles apart at best, so totals that fall due together
leave one after another. A normal control flit leaves at least once every
REFRESH cycles plus the packer latency.

Transmit sequence and window
----------------------------

Data flits are numbered from 0 after every flush, modulo 1,024. The
sender keeps ``oldest`` (oldest unacked number) and ``next`` (next new
number). A new data flit may start only while ``(next - oldest) mod 1024``
is below WINDOW (1 to 96). The 32 ring entries above 96 are headroom for
flits already past the window check in the packer pipeline, so the window
may be exceeded by flits in flight but never by more than 32.

Cumulative ack
~~~~~~~~~~~~~~

A received ACK ``a`` that passed the checks acks every flit up to ``a``:
``oldest`` becomes ``a + 1`` when ``a + 1`` is later than ``oldest``. A cell
is freed when the flit that holds its last slot is acked. The descriptors
are freed by a walk of one per cycle behind ``oldest``, and a cell is freed
by exactly one flit, so the order of frees within the walk is free. The
walk holds at the descriptor of a replayed flit that the packer has taken
until the packer has read that flit's cells, so a cell is never read after
it is freed.

NAK and rewind
~~~~~~~~~~~~~~

A NAK flag carries an ack. The sender applies the ack first, then moves
its replay pointer to ``a + 1`` and replays every flit from there to
``next - 1`` in order. A NAK whose ack leaves no flit unacked moves nothing
and is not a rewind. Replayed flits keep their number, class, slot layout
and EOP mask, and carry fresh ACK, NAK and credit fields. A replay goes
ahead of new data flits.

Replay timer
~~~~~~~~~~~~

The replay timer runs in ACTIVE while some flit is unacked. It restarts
from zero on ack progress, on every rewind and on entry to ACTIVE. When it
reaches REPLAY_TIMER cycles, the replay pointer moves to ``oldest`` and the
timer restarts (a timer rewind, counted in REWIND and TIMER_REPLAY). A NAK
and a timer expiry in one cycle make one rewind, to the NAK's ack + 1,
counted as a NAK rewind.

Rewinds are counted in STATUS.REWINDS, which restarts at zero on ack
progress, on entry to RETRAIN and on a flush. When that count exceeds
REPLAY_THRESH, the bridge requests a retrain.

Duplicates
~~~~~~~~~~

A data flit up to 128 behind the expected number is a duplicate of a flit
already accepted. It is dropped without a NAK, and its ACK, NAK and credit
fields are used when they pass step 5. A duplicate shows that the sender
missed the ack, so it counts as an ack advance for coalescing: a control
flit carries the ack within COAL_BOUND cycles if no data flit does.


Link states
-----------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - State
     - Behaviour
   * - DOWN
     - Entered at reset. Nothing is sent and received flits are dropped.
       Goes to INIT when ``phy_link_up`` is high.
   * - INIT
     - Session handshake (below). Only INIT and INIT_ACK are sent, and
       normal flits are dropped without a NAK. Goes to DOWN when
       ``phy_link_up`` falls, and to ACTIVE on an INIT_ACK that echoes the
       own tag.
   * - ACTIVE
     - Traffic. Goes to RETRAIN on a retrain request or a fall of
       ``phy_link_up``, and to INIT (with a flush) on a received INIT or a
       software re-init.
   * - RETRAIN
     - Link down for training. Returns to ACTIVE when ``phy_link_up``
       rises. Goes to FAILED when the retrain lasts longer than
       RETRAIN_TIMEOUT. A retrain request that would take the retrain count
       above RETRAIN_LIMIT goes from ACTIVE to FAILED directly.
   * - FAILED
     - Nothing is sent. Left only by a software re-init.

Link bring-up
~~~~~~~~~~~~~

Every bridge has a 10-bit session tag. It grows by one, modulo 1,024, on
every entry to INIT (from DOWN, on a flush, or on a software re-init). A
bridge also records the peer's tag once it learns it, and forgets it on
every entry to INIT.

After reset the tag is 0, and the bridge stays silent for 128 cycles (four
INIT periods). It enters INIT as usual when ``phy_link_up`` is high, but
during the silence it sends nothing and uses no received flit, except that
it notes the echo field of every INIT_ACK with good CRCs. The first INIT
after reset therefore carries the last echo noted plus one, or 1 when none
was seen. When ``phy_link_up`` is high by then, its first beat is sampled
at edge E1 + 135 (E1 as under Reset), because the hold ends at E1 + 128 and
the packer takes 7 cycles. The peer may still hold, and echo, a tag of the
bridge from before the reset. Without the hold, a new tag could equal that
old one, and an answer meant for the old session would be taken as a
handshake of the new one. The hold must outlast a round trip plus one INIT period,
which 128 cycles does for a one-way delay of up to 40 cycles.

In INIT a bridge sends a flit every 32 cycles: INIT while it does not know
the peer's tag, and INIT_ACK (own tag, echo = peer tag, active = 0) once it
does. It sends the first one at once on entering INIT, and it answers a
newly learnt peer tag in the next 32-cycle slot. An INIT or INIT_ACK that
starts within 12 cycles after the last beat of a received INIT or INIT_ACK
may still carry the content from before it. The first flit after entry to
INIT is formed on entry, so it carries only a peer tag recorded by then,
however late it starts.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Received
     - State
     - Action
   * - INIT(t)
     - INIT
     - Record peer = t and send INIT_ACK.
   * - INIT(t)
     - ACTIVE
     - The peer was reset or re-inited. Set IRQ_STATUS.PEER_INIT, flush,
       enter INIT with a new own tag, record peer = t and send INIT_ACK.
   * - INIT_ACK(t, e, a)
     - INIT
     - When e equals the own tag: record peer = t, enter ACTIVE, and when
       a = 0 send one INIT_ACK(own, t, 1). When e differs: record peer = t
       and keep sending INIT_ACK, because the peer knows only an older
       tag.
   * - INIT_ACK(t, e, a)
     - ACTIVE
     - When t differs from the recorded peer tag, the peer has started a
       new session: handle it as INIT(t). Otherwise, when e equals the own
       tag and a = 0, answer with INIT_ACK(own, t, 1). Ignore every other
       INIT_ACK.
   * - INIT or INIT_ACK
     - DOWN, RETRAIN, FAILED
     - Ignored.

A bridge enters ACTIVE only on an INIT_ACK that echoes its current tag,
never on a normal flit. Because the link keeps flits in order, an INIT
sent before an INIT_ACK never arrives after it. The tags keep two
overlapping re-inits from leaving the ends in different sessions. An
INIT_ACK that answers an older INIT carries an older echo, and it is not
taken as a handshake of the current session.

Flush
~~~~~

A flush runs on an INIT received in ACTIVE, on a software re-init, and on
the re-init that leaves FAILED. STATUS.FLUSH is high while it runs.

* Transmit: every unacked flit is dropped and its cells are freed as lost.
  An unacked flit here is every flit that took a sequence number,
  including one that was committed but never reached the wire because the
  link stopped. The packer drops its carry cell and the rest of any packet
  whose start went into such a flit, freeing those cells as they arrive up
  to the end-of-packet cell. All these cells count in LOST_CELLS and set
  IRQ_STATUS.LOST. Whole packets still queued stay and are sent after the
  handshake. Sequence numbers restart at 0, and the far-end ledger
  restarts with ``S = R = 0`` and the limits sampled on entry to INIT.
* Receive: the expected number becomes 0 and the last accepted number all
  ones, the NAK state clears, the partly received cell is discarded, and
  the receive buffer is emptied without release. The released totals
  restart at 0.
* Egress: every packet left open at egress gets an abort beat, as
  described under Egress.

INIT and INIT_ACK may go out while the flush runs. New data flits wait
until it has ended. The rest of a started packet is discarded whenever its
cells arrive, which holds up only its own class.

Retrain
~~~~~~~

In ACTIVE, a retrain starts when REWINDS exceeds REPLAY_THRESH, when
software writes CTRL.RETRAIN, or when ``phy_link_up`` falls. The handshake
is given under PHY. On entry to RETRAIN:

* RETRAINS grows by one, unless no data flit is unacked, in which case it
  stays at zero;
* REWINDS restarts at zero, so the link does not ask again at once after
  it comes back;
* the replay pointer moves to ``oldest``, and the first replayed flit is
  fetched while the link is down.

When the retrain starts with a fall of ``phy_link_up``, the replay pointer
moves to ``oldest`` already in the cycle of the fall, and the flits in the
transmit pipeline are dropped (PHY above). A flit committed in that cycle
is among the flits replayed and is unacked on entry. No data flit takes a
sequence number in RETRAIN or FAILED.

When ``phy_link_up`` rises, the bridge returns to ACTIVE. The receiver
clears its NAK state and keeps its expected number, the replay timer
restarts, and the first replayed flit leaves within 8 cycles of the edge
that samples ``phy_link_up`` high. This holds at both ends, whichever end
asked, for any training from 1 cycle of ``phy_link_up`` low to 2,000.
A NAK flag requested before the fall and not yet sent leaves with the first
flit after link-up. Lossless cells are neither lost nor repeated at
egress.

RETRAINS is cleared by ack progress, by a flush and while no data flit is
unacked. When a retrain would take it above
RETRAIN_LIMIT, the bridge enters FAILED from ACTIVE instead of retraining,
so it raises no ``phy_retrain_req`` and the RETRAIN counter is not
incremented. The bridge also enters FAILED at edge F + RETRAIN_TIMEOUT + 1,
where F is the edge that entered RETRAIN, unless that edge samples
``phy_link_up`` high after its fall. Either way
IRQ_STATUS.FAILED is set. With the reset values, four retrains without ack
progress are made and the request for a fifth fails the link.

FAILED
~~~~~~

A failed bridge sends nothing and uses no received flit. Its ingress goes
on admitting cells until its store fills. A write of CTRL.REINIT flushes
and enters INIT when ``phy_link_up`` is high, or DOWN when it is low. As in
every state, the write is ignored while STATUS.FLUSH is high, so software
that finds FAILED during a flush writes REINIT again after the flush.

Reset
-----

``rst_n`` low resets the whole bridge at once. While it is low, and at the
first rising edge of ``clk`` at which it is high, no port accepts or
offers a transfer: ``s_axis_tready``, ``pready``, ``die_credit_valid``,
``m_axis_tvalid``, ``phy_tx_valid``, ``phy_retrain_req`` and ``irq`` are
low, and the receive side takes no beat. Call that first edge E1.

After reset the link is DOWN with tag 0 and no peer tag, sequence numbers
are 0, the last accepted number is all ones, every ledger and total is 0,
every store and queue is empty, no die credit is outstanding, every
register holds its reset value and every counter is zero.

An access in the first cycle after reset sees that state:

* an APB access whose setup cycle ends at E1 completes at the next edge,
  reads reset values, and a write in it takes effect;
* ``s_axis_tready`` may rise from the cycle after E1. A best-effort packet
  offered from E1 on is admitted, because the pool is empty. A lossless
  beat offered before the first credit of its class counts CREDIT_ERR;
* die credits may start in the cycle after E1, and with the reset values
  the bridge grants 64 credits to each lossless class without waiting for
  the link;
* received flits are used for nothing but the echo of INIT_ACK during
  the reset hold, and with ``phy_link_up`` high the link enters INIT and
  the first beat of its first INIT is sampled at edge E1 + 135.

Reset of one bridge
~~~~~~~~~~~~~~~~~~~

When bridge A is reset while its peer B is ACTIVE, the following happens.

#. A stops sending at once. B sees no flits, its replay timer rewinds,
   and B may request retrains. If A stays in reset long enough for B to
   exceed RETRAIN_LIMIT, B enters FAILED and needs a software re-init.
#. After the reset hold A enters INIT and sends INIT.
#. B, ACTIVE, takes the INIT as a peer reset. It sets PEER_INIT, flushes
   and answers. B's unacked flits and the rest of each packet it had
   started are lost and counted. B closes each packet of A's that was open
   at B's egress with an abort beat.
#. The handshake completes and both bridges carry traffic again. Whole
   packets that waited in B's queues are delivered to A's die intact.

After the handshake, every class at each egress starts at a packet
boundary. At egress, a packet started before the flush either completes
or ends with an abort beat, and no lossless cell is delivered twice.

The die attached to the reset bridge must follow these rules, because the
reset destroys the bridge's state of the die interface:

* zero its ingress credits for every class;
* discard any egress packet it was receiving (no abort beat comes for
  it);
* resume ingress of each class only at a packet start.

Registers
---------

The register block is an APB slave with a 12-bit byte address and 32-bit
data. ``pready`` is high in every cycle out of reset, so an access takes
a setup cycle and one access cycle. An address that is not in the tables
below, including one with ``paddr[1:0]`` not zero, returns ``pslverr``
high and read data zero, and a write to it changes nothing. A write to a
read-only register or field is ignored without an error. Bits not named
in a register read as zero.

A write takes effect at the clock edge that ends its access phase, and
the new value is used by the hardware from the next cycle on. The
exceptions are RX_ALLOC and CREDIT_LIMIT, which the link uses only as
sampled on entry to INIT, and MIN, ALPHA and CREDIT_CAP, which admission
takes with the delays that the admission rule gives. A read returns the
value at the start or at the end of the setup cycle, which is free, so a
register that hardware changes in that cycle may read either way.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 18 10 8 40

   * - Address
     - Name
     - Fields
     - Reset
     - Access
     - Notes
   * - 0x000
     - CTRL
     - 0 REINIT, 1 RETRAIN
     - 0
     - W, reads 0
     - Write one to start. REINIT flushes and restarts link bring-up from
       any state and is the only way out of FAILED. It is ignored while a
       flush runs (STATUS.FLUSH). RETRAIN requests a retrain and acts only
       in ACTIVE. When both are written at once, REINIT wins.
   * - 0x004
     - STATUS
     - 2:0 STATE, 4 LINK_UP, 5 RETRAIN_REQ, 6 FLUSH, 15:8 REWINDS,
       23:16 RETRAINS
     - 0
     - RO
     - STATE is 0 DOWN, 1 INIT, 2 ACTIVE, 3 RETRAIN, 4 FAILED. LINK_UP and
       RETRAIN_REQ mirror ``phy_link_up`` and ``phy_retrain_req``. FLUSH is
       high while a flush runs. REWINDS counts rewinds (Replay timer) and
       RETRAINS retrains (Retrain), and both stop at 255.
   * - 0x008
     - IRQ_STATUS
     - 0 FAILED, 1 LINK_DOWN, 2 PEER_INIT, 3 CREDIT_ERR, 4 LOST
     - 0
     - W1C
     - Set by hardware events (see Interrupt). Write one to clear a bit.
   * - 0x00C
     - IRQ_ENABLE
     - 4:0, as IRQ_STATUS
     - 0
     - RW
     -
   * - 0x010
     - BE_MAX
     - 11:0
     - 32
     - RW
     - Maximum best-effort packet in cells. A written value of 0 becomes
       1, and one above 2,048 becomes 2,048.
   * - 0x014
     - WINDOW
     - 6:0
     - 96
     - RW
     - Window limit in flits. A written value of 0 becomes 1, and one
       above 96 becomes 96.
   * - 0x018
     - REPLAY_TIMER
     - 15:0
     - 512
     - RW
     - Replay timer in cycles. Zero makes the timer expire in every cycle
       in which it runs.
   * - 0x01C
     - COAL_BOUND
     - 15:0
     - 32
     - RW
     - Coalescing bound in cycles.
   * - 0x020
     - REFRESH
     - 15:0
     - 1024
     - RW
     - Refresh interval in cycles.
   * - 0x024
     - REPLAY_THRESH
     - 7:0
     - 8
     - RW
     - A retrain is requested when REWINDS exceeds this value.
   * - 0x028
     - RETRAIN_LIMIT
     - 7:0
     - 4
     - RW
     - FAILED is entered when RETRAINS exceeds this value.
   * - 0x02C
     - RETRAIN_TIMEOUT
     - 19:0
     - 8192
     - RW
     - Length of a retrain, in cycles, after which FAILED is entered
       (Retrain).
   * - 0x030
     - TAGS
     - 9:0 OWN, 25:16 PEER, 31 PEER_VALID
     - 0
     - RO
     - Own session tag, the peer's tag last recorded, and whether a peer
       tag has been recorded since the own tag last changed.

The clamps of BE_MAX and WINDOW, and of MIN and CREDIT_LIMIT below, compare
the whole 32-bit written value. Every other field keeps the low bits of
the written value that fit its width.

Per-class registers
~~~~~~~~~~~~~~~~~~~

Each array holds eight words, class ``c`` at base + 4c.

.. list-table::
   :header-rows: 1
   :widths: 14 14 8 8 8 48

   * - Addresses
     - Name
     - Field
     - Reset
     - Access
     - Notes
   * - 0x100 to 0x11C
     - MIN
     - 11:0
     - 64
     - RW
     - Reserved minimum in cells. A value above 2,048 becomes 2,048.
   * - 0x120 to 0x13C
     - ALPHA
     - 2:0
     - 3
     - RW
     - Threshold factor, alpha = 2^(ALPHA - 3), from 1/8 to 16.
   * - 0x140 to 0x15C
     - CREDIT_CAP
     - 11:0
     - 64
     - RW
     - Cap on outstanding die credits. Used for classes 0 to 5 only.
   * - 0x160 to 0x17C
     - QUANTUM
     - 7:0
     - 15
     - RW
     - Deficit round-robin quantum in cells. A value of 0 becomes 1.
   * - 0x180 to 0x19C
     - RX_ALLOC
     - 10:0
     - 128
     - RW
     - Receive allocation in cells. A write whose value, added to the
       other seven, exceeds 1,024 is refused with ``pslverr`` and changes
       nothing. At reset the eight sum to 1,024, so you must lower one
       before you raise another. Sampled on entry to INIT.
   * - 0x1A0 to 0x1BC
     - CREDIT_LIMIT
     - 10:0
     - 128
     - RW
     - Far-end credit limit in cells. A value above 1,024 becomes 1,024.
       Sampled on entry to INIT.

Counters
~~~~~~~~

Counter ``i`` is a 32-bit register at 0x200 + 4i, reset to zero. It
counts up by the number of events in a cycle and wraps modulo 2^32. A
write of any value clears it. When a write and an increment fall in the
same cycle, the counter holds that increment afterwards.

.. list-table::
   :header-rows: 1
   :widths: 8 6 18 68

   * - Address
     - Index
     - Name
     - Counts
   * - 0x200
     - 0
     - CRC_ERR
     - Received flits with a bad CRC0 or CRC1, and flits cut short.
   * - 0x204
     - 1
     - SEQ_ERR
     - Normal flits that were ahead of the expected number (ACTIVE only).
   * - 0x208
     - 2
     - HDR_ERR
     - Flits that failed step 2, 5 or 6 of the receive checks.
   * - 0x20C
     - 3
     - DUP
     - Duplicate data flits dropped.
   * - 0x210
     - 4
     - NAK_SENT
     - Flits sent with the NAK flag.
   * - 0x214
     - 5
     - NAK_RCVD
     - Received normal flits with the NAK flag whose fields were used.
   * - 0x218
     - 6
     - REWIND
     - Rewinds, by NAK or by timer.
   * - 0x21C
     - 7
     - TIMER_REPLAY
     - Rewinds by the replay timer.
   * - 0x220
     - 8
     - RETRAIN
     - Entries to RETRAIN.
   * - 0x224
     - 9
     - FLIT_SENT
     - Flits sent, of every kind.
   * - 0x228
     - 10
     - FLIT_RCVD
     - Flits received whole with both CRCs good, of every kind.
   * - 0x22C
     - 11
     - BE_DROP
     - Best-effort packets rejected at their first beat.
   * - 0x230
     - 12
     - OVERSIZE
     - Best-effort packets cut at BE_MAX cells.
   * - 0x234
     - 13
     - CREDIT_ERR
     - Lossless beats accepted with no outstanding die credit.
   * - 0x238
     - 14
     - LOST_CELLS
     - Transmit cells freed by a flush without being acked (cells of
       dropped descriptors, the carry cell, and the rest of a packet whose
       start had been sent). Receive-buffer cells emptied by a flush are
       not counted.

Interrupt
~~~~~~~~~

``irq`` is high in the cycle after any bit of IRQ_STATUS AND IRQ_ENABLE is
set, and low in the cycle after none is. The status bits are set by
these events:

.. list-table::
   :header-rows: 1
   :widths: 6 16 78

   * - Bit
     - Name
     - Set when
   * - 0
     - FAILED
     - The link enters FAILED.
   * - 1
     - LINK_DOWN
     - ``phy_link_up`` falls in INIT or ACTIVE without a retrain request
       from this bridge. A request whose stop still waits for the flit on
       the wire counts as one.
   * - 2
     - PEER_INIT
     - An INIT arrives in ACTIVE (the peer was reset or re-inited).
   * - 3
     - CREDIT_ERR
     - A lossless beat is accepted with no outstanding die credit.
   * - 4
     - LOST
     - A flush frees at least one transmit cell as lost.

A hardware set wins over a write-one-to-clear of the same bit in the same
cycle.

Collisions
----------

Where two requests meet on one address or resource in one cycle, the
outcome is as follows. Where the order is free, a test must accept either
order.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Meeting
     - Outcome
   * - Enqueue and dequeue of one class
     - Both happen. The dequeue takes cells from the head, and the new
       cell joins the tail. A cell enqueued into an empty class is
       visible, and can be dequeued, from the next cycle on.
   * - Packer read and ingress write on one transmit bank
     - The read wins. The write goes to another bank, and when no other
       bank has a free cell the ingress waits with ``s_axis_tready`` low.
   * - Cell write and egress read on one receive bank
     - The write wins, because the PHY cannot be held off. The egress
       skips that cycle or serves another class.
   * - Die credit and a grant request (a best-effort first beat or a
       lossless beat without credit)
     - One grant per cycle. The request goes first, but in the cycle after
       a request has kept a due die credit back, the request waits (its
       beat waits in the ingress buffer) and the credit is issued,
       so a stream of requests cannot starve die credits.
   * - Grant and cell free, grant and MIN write
     - The grant sees every free and ALPHA or CREDIT_CAP write that
       arrived two or more cycles earlier, and every MIN write that
       arrived three or more cycles earlier. Within one cycle the order is
       free, and no grant takes committed past 2,048.
   * - Ack walk during a rewind
     - Independent. The walk frees flits before ``oldest``, and the
       replay starts at or after ``oldest``.
   * - NAK during a replay
     - The ack is applied, then the replay pointer moves to ack + 1, which
       may be behind or ahead of where it was. A flit the packer has
       already taken is still sent, and it starts at most 12 cycles after
       the edge that samples the last beat of the flit that carried the
       NAK.
   * - Ack passing the replay pointer
     - The replay pointer moves up to ``oldest``. A replayed flit the
       packer has already taken is still sent, starting at most 12 cycles
       after the edge that samples the last beat of the flit that carried
       the ack, and the ack walk waits for its cells to be read.
   * - NAK and timer expiry
     - One rewind, to ack + 1, counted as a NAK rewind.
   * - Retrain during a replay
     - On a retrain request the flit on the wire finishes. On a fall of
       ``phy_link_up`` it is cut and dropped with every flit behind it. The
       replay pointer moves to ``oldest``, and after link-up the replay runs
       from there.
   * - INIT during a flush
     - In INIT the bridge records the peer tag and answers with INIT_ACK.
       The flush is not restarted, and the own tag does not change. The
       handshake can reach ACTIVE while the transmit flush walk still runs
       (STATUS.FLUSH high), and an INIT with a new peer tag received then is
       handled as in ACTIVE: a new flush and a new own tag.
   * - Software re-init during a flush
     - Ignored.
   * - Software re-init and retrain request
     - The re-init wins.
   * - Peer INIT or INIT_ACK and software re-init in one cycle, in INIT
       or ACTIVE
     - One flush and one new own tag. The flit is judged in INIT with the
       new own tag, so the peer tag is recorded and the bridge answers
       with INIT_ACK. An INIT_ACK, which echoes the old own tag, does not
       complete the handshake.
   * - Link-up fall and retrain request
     - One retrain. The fall wins: the bridge enters RETRAIN in the next
       cycle, also while a requested stop still waits for the flit on the
       wire, and raises no request.
   * - Link-up fall and a data flit commit
     - The flit committed in the cycle of the fall is dropped with the
       others in the pipeline and replayed after link-up.
   * - APB write and hardware increment of a counter
     - The counter holds the increment after the write.
   * - APB write-one-to-clear and hardware set of an interrupt bit
     - The bit stays set.
   * - APB write and hardware use of a register
     - The hardware uses the new value from the next cycle on.
   * - Credit total received and credit taken by a flit, one class
     - Both apply. ``R`` takes the total and ``S`` grows by the cells.
   * - Released total change and credit-field binding
     - The order is free. A change missed by one flit goes in a later one.
   * - Both credit entries on one class
     - Both carry the same total.
   * - New flit start during a received flit
     - The old flit is cut short and dropped (CRC_ERR). The new one is
       received.

Protocol model
--------------

The link protocol and the replay pipeline are model-checked with rumur.
``make model`` builds and runs every model in ``model/`` (the generated C
is compiled with ``-O2 -mcx16``) and fails on any error or time-out.

``model/link.m`` holds two bridges and the PHY. Messages are whole flits,
and one rule is one event. Data flows from bridge A to bridge B only. B
sends control flits that carry its acks, NAKs and credit totals, and both
bridges run the handshake, flush and retrain. The model has 3-bit sequence
numbers, a ring of 4 and a window of 2 (the shape of 1,024, 128 and 96),
one class with one cell per data flit, credit totals modulo 2 against an
allocation of 1, 3-bit session tags, a channel of two flits each way,
REPLAY_THRESH 1 and RETRAIN_LIMIT 1. The channel may corrupt one flit, the
PHY may drop the link once on its own, either bridge may be reset once and
re-inited once, and the replay timer may fire early once. Re-init out of
FAILED is always allowed. The model checks that a good flit always passes
the ack and credit range checks, that an accepted flit is the next one
sent in the current session (by a hidden session tag and sequence epoch),
that an ack never covers a flit the peer did not accept, that no unacked
flit is freed twice or replayed after it is freed, that far-end credit
stays within the allocation, that a retrain by the rewind threshold is
always preceded by a fault, and that no state is stuck (rumur's deadlock
check). As a liveness property, it checks that from every state both ends
can reach ACTIVE in one session with nothing unacked.

``model/replay.m`` is the transmit side, one rule per clock cycle. It has
the descriptor ring (4 entries, window 2 and headroom 2), three cells of
two slots, flits of up to three slots so that a cell can span two flits,
the carry cell, a registered window check two flit stages ahead of commit,
commit writing the descriptor, a two-stage replay read, the ack walk of
one descriptor per cycle, NAK as ack then rewind, the timer rewind, the
replay pointer moved by a passing ack, and a receiver that accepts in
order. A flit holds the wire for two cycles. It checks that a commit never
overwrites a live descriptor, that a cell is freed once and only after
the flit holding its last slot was accepted, that no freed cell is read
for a replay, that the accepted stream equals the committed stream with
the cell data of commit time, and that no state is stuck (rumur's
deadlock check). A liveness property (every flit can be acked and every
descriptor freed) was also written, but its check did not finish within
five minutes and was taken out.

Both models leave out multiple classes, slot packing beyond one class,
the EOP mask, abort beats, admission and the egress scheduler (covered by
the unit tests), and they abstract time. The link model lets the replay
timer fire only when nothing that could ack is in flight and the peer
owes no flit, because the timer outlasts a round trip. It treats the reset
hold as ending once every flit of the old incarnation has arrived.

To finish within five minutes the link model leaves out data from B to A.
Acks therefore never ride on data flits, the two ends never replay at the
same time, and a corrupted flit at A raises no NAK. The refresh flit is
sent only while the peer's view of the ack, credit total or next sequence
number is out of date, since otherwise it changes nothing. The two
bridges have different roles, so symmetry reduction is not used. The full
model, with data both ways and the two bridges as a scalarset, did not
finish within five minutes (no error in the first 4,090,000 states). The
replay model takes an ack either for everything the receiver has accepted
or for the oldest flit only.

The models found four faults in the plan, each now fixed in this
specification and listed in the design review: a link drop during
bring-up that left the link down (an INIT_ACK with a new peer tag in
ACTIVE is now handled as INIT), tag reuse after a reset (the reset hold
with echo learning), a lost ack that a duplicate never repeats (a
duplicate now counts as an ack advance), and a replayed flit reading
cells freed by a passing ack (the ack walk holds at a taken replay flit).
They also settled that REWINDS restarts at zero on entry to RETRAIN, that
a NAK with nothing unacked is not a rewind, and that a NAK and a timer
expiry in one cycle make one rewind.

The results below are from ``make BUILD=build/murphi model``, which
finished in 86 s on a shared machine with 8 hardware threads. The replay
model took 81 s in an earlier run on a busier machine, so allow for that
variation when you judge the margin to five minutes.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Model
     - Result of the last run
   * - ``replay.m``
     - No error. 425,536 states, 7 s.
   * - ``link.m``
     - No error, liveness property proved. 4,241,384 states, 69 s.
