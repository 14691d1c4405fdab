Traffic manager buffer pipeline model
=====================================

The buffer pipeline of the traffic manager reads the queue table, the
class contexts and the free bitmaps in one cycle and writes them one or
two cycles later, so its hazards are between neighbouring cycles.
``model/tm_buf.m`` holds it one clock cycle at a time with rumur, with all
its tables (bank rows with their side fields, free bitmaps, queue table,
class contexts, discard chain, port read state) and only the forwards
listed below. It searches every reachable state at the smallest size at
which allocation, writes, enqueues, two reads, the discard walker and the
frees meet. The faults it found are listed under Findings, each with the
rule the specification needs and the unit test that reproduces it. The
committed model contains those rules and passes.

Running the model
-----------------

``make tm-model`` translates the model with rumur for two threads,
compiles the C with ``-O2 -mcx16`` and runs it with a limit of five
minutes. It fails on an error, on a cover property that is never reached
and on a run past the limit. ``make model`` runs it too, with the other
models. Neither target is part of CI. If rumur is missing, install its
Debian package (``apt-get install rumur``).

The figure below is from one run of ``make tm-model`` on a shared machine
with 8 hardware threads and a load average near 21, as rumur reports it.
Expect the time to vary with the load.

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - Model
     - States
     - Rules fired
     - Time (s)
   * - ``tm_buf``
     - 2,407,728
     - 12,228,048
     - 217

Model
-----

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Parameter
     - Model
     - Full size
   * - Cells
     - 6
     - 4,096
   * - Banks and rows
     - 3 of 2
     - 16 of 256
   * - Cap on allocated empty cells in a bank (CAP)
     - 1
     - 5
   * - Allocated empty cells at most
     - 4
     - 73
   * - Queues and ports
     - 2 and 2, queue q on port q
     - 64 and 8
   * - Ingress classes
     - 1
     - 8
   * - Read latency
     - 1
     - 3 at most
   * - Beats of a complete packet
     - 1 or 2
     - 1 to 144

One rule is one cycle. The ingress pipeline has three stages, as in the
budget of the plan.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - S1
     - The beat is registered with its class's context. A first beat also
       reads its queue's tail.
   * - S2
     - A first beat is admitted or dropped. One cell is allocated, as the
       successor of the beat's cell. The class context is written.
   * - S3
     - The beat's cell is written with its data and side field. A last
       beat is enqueued by moving the queue's tail to the new empty cell
       and adding to the queue's packet and cell counts.

Each cycle the source may send a beat: a first beat to either queue, a
one-beat packet, a middle beat, a last beat, or an abort beat after a
middle beat. The class's context, not the source, decides whether the
block takes a beat as a first beat. Admission drops a first beat only
when no cell can be allocated, which follows the same path as a lossy
drop by threshold. A middle or last beat that finds no cell cuts its
packet.

An idle port chooses its queue as soon as it holds a complete packet. A
port then issues one read at a time, from the cycle after the choice or
after the previous return. The read engine issues up to two reads a cycle,
to banks that differ from each other and from the cycle's write, and may
hold port 0 back in any cycle (its FIFO is full). Port 1 is served
whenever its bank allows. A read returns the row in the next cycle, and
the return advances the queue's head from the side field and frees the
cell. The discard walker reads the head of the discard chain in a slot the
ports leave, and frees the cell at the return.

The model checks the following:

- Cell ownership. After every cycle, a walk of the free bitmaps, each
  queue's chain from head to tail, the packet waiting in S3 for its
  enqueue, the open packet, and the discard chain finds every cell
  exactly once, as free, allocated empty (a queue's tail, the open
  packet's next cell, the discard tail), in an open packet, queued
  (including a cell being read), or with the walker. Each chain must end at
  the cell its table names, and each queue's packet count must match the
  end-of-packet bits on its chain.
- Writes. Every write goes to an allocated cell that has not been written
  since its allocation.
- Data and order. Every beat carries its queue, its index in the packet
  and a tag that numbers the packets of its queue. A port read must return
  the oldest enqueued packet's tag, the next index, and an end-of-packet
  bit exactly at the packet's enqueued length, and must not find an
  unwritten row.
- Deadlock. rumur's deadlock check finds a state in which no cycle changes
  anything. Since the source can always send a beat, this check is weak,
  and progress is listed under what the model leaves out.
- Cover properties for each forward, for an allocation from a bank at the
  cap, for two port reads beside a write, for the walker reading beside a
  port read and waiting for a bank, for a drop, and for cuts with and
  without a second cell.

Findings
--------

The model found one fault in the plan and confirmed the two forwards that
the plan states: without either of them it fails. Each trace below is in
cycles of the model, from reset (queue 0's tail is cell 0, queue 1's is
cell 1, the discard tail is cell 2). Each needs the unit test named with
it.

B1. A beat reads its class's context before the beat ahead writes it
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Cycle 1: the first beat of packet A (queue 0) enters S1, reads the idle
context and takes tail cell 0. Cycle 2: A's first beat in S2 allocates
cell 3 as its next cell and opens the context. A's second beat enters S1
and reads the context as it was, idle. Cycle 3: the second beat is taken
as a new first beat, so it fills cell 0 again and allocates cell 4. Cell 3
is lost and cell 0 is written twice.

The plan states the context read in S1 and the context write in S2, and
no forward between them. The specification must say that a beat in S1
takes its class's context as S2 writes it in the same cycle (next cell,
open or dropping, count, first and second cells).

Test: ``tb_buf_ctx_back_to_back``. Send a two-beat packet and then a
three-beat packet of one class on consecutive cycles with no other class
between them, and check every cell's owner and the data read.

B2. A first beat fills the tail that a last beat in S2 replaces
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Without the forward from S2: cycle 1, one-beat packet A to queue 0 enters
S1 and takes tail cell 0. Cycle 2, A in S2 allocates cell 3 as the new
tail, and the first beat of B to queue 0 enters S1 and reads tail cell 0
from the queue table. Cycle 3, A writes cell 0 and moves the tail to cell
3, and B in S2 opens its packet on cell 0 again. A is overwritten and
cell 3 is left as an empty tail that no packet fills. This is the first
case of the design review's finding on back-to-back packets, and the
plan's forward fixes it: a first beat takes the new tail allocated in S2
by a last beat of its queue.

Test: ``tb_buf_only_then_first``. Send a one-beat packet and a first beat
to the same queue on consecutive cycles, and check that both packets are
read whole, in order.

B3. A first beat fills the tail that a last beat in S3 replaces
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Without the forward from S3: cycle 1, one-beat packet A to queue 0 enters
S1. Cycle 2, A in S2 allocates cell 3 and no beat is sent. Cycle 3, A in
S3 writes cell 0 and moves the tail to cell 3 at the end of the cycle,
while the first beat of B to queue 0 enters S1 and reads tail cell 0.
Cycle 4, B opens its packet on cell 0 and overwrites A. The plan's forward
covers this case too: the last beat is still in the pipeline while it is
in S3.

Test: ``tb_buf_only_gap_first``. As B2 with one idle cycle between the two
packets.

B4. A port chooses a packet it has just read
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Without the decremented count: cycle 1, one-beat packet A to queue 0;
cycle 3 writes cell 0 and enqueues A (one packet, tail cell 3). Cycle 4,
port 0 chooses queue 0. Cycle 5, it reads cell 0. Cycle 6, the read
returns with end of packet, the head moves to cell 3 and cell 0 is freed,
and the port chooses again from the packet count of 1 that the queue
table still holds. Cycle 7, it reads cell 3, the queue's empty tail, and
in cycle 8 the read returns a row that was never written. This is the read-side case of the
design review's finding, and the plan's forward of the decremented count
fixes it.

Test: ``tb_qm_choice_at_last_return``. Hold one one-cell packet in a queue,
let its port read it with the port ready to choose again, and check that
the port stays idle and the tail is not freed.

B5. A port chooses again from the head it has just freed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Without the returned next-cell pointer: one-beat packet A (cell 0) and
two-beat packet B (cells 3 and 4) are enqueued on queue 0. Port 0 reads
cell 0, and in the cycle that read returns it chooses B, but takes the
head from the queue table, which still names cell 0. Its next read finds
cell 0 freed and unwritten. The plan's forward of the returned pointer
fixes it.

Test: ``tb_qm_choice_head_forward``. Enqueue a one-cell and a two-cell
packet on one queue, read them back to back, and check the data.

Decisions in the model
----------------------

The plan leaves these open. The model decides them as follows, and the
specification should state each one.

- Allocation and free in one bank. The allocator reads the free bitmaps at
  the start of the cycle, so a cell freed in a cycle can be allocated from
  the next cycle on. An allocation and up to two frees in one bank in one
  cycle all take effect.
- The cap. A cell counts toward its bank's cap from its allocation until
  its beat leaves S2. The allocator takes the next bank in round-robin
  order that has a free cell and is below the cap, and its lowest free
  row, and moves its pointer to the bank after the one taken. When only
  banks at the cap have free cells, it takes a cell from the first of
  those, because refusing would cut a packet while the buffer has room.
- A first beat and an enqueue on one queue. A first beat takes the new
  tail from a last beat of its queue in S2 or S3 (B2, B3). An enqueue in
  S3 and a return on the same queue in one cycle both take effect: the
  packet count goes up and down by one and the cell count by the
  packet's cells and one. Only returns move the head, and only enqueues
  move the tail.
- A choice and a read return. A choice in the cycle of a packet's last
  return uses the returned next-cell pointer and the decremented packet
  count (B4, B5). An enqueue in the same cycle counts from the next cycle.
- Next reads. A port's or the walker's next read issues no earlier than
  the cycle after the return that names its cell. There is no forward
  from a return to a read issue.
- Cut packets. The discard chain is kept like a queue, with a head, a
  count and its own allocated empty tail. The cut beat uses its write slot
  to write the discard tail's side field with the packet's second cell,
  or with its empty next cell when it has no second cell, and that next
  cell becomes the discard tail. The packet's first cell stays as its
  queue's empty tail. This keeps every cut packet on one chain with no
  list of cut packets, and costs one more allocated empty cell (73 at
  full size, below the 80 that the cap allows).
- The walker's slot rule. The walker issues a read of the discard head
  when fewer than two port reads issue in the cycle and its bank differs
  from theirs and from the write. It frees the cell and advances the
  head at the return.
- Reset. Queue q's empty tail is cell q and the discard tail is the next
  cell, so at full size the 64 tails spread four to a bank and bank 0 also
  holds the discard tail, at the cap.
- Read latency. The model returns a read in the cycle after its issue.
  The forwards above depend on the return cycle, not on the latency, and
  a read's bank is busy only in its issue cycle.

What the model leaves out
-------------------------

- Admission by thresholds and the accounting of classes. A first beat is
  dropped only when no cell can be allocated, and a cut happens on an
  abort beat or when no cell can be allocated.
- More than one ingress class. Beats of two classes interleaved beat by
  beat are not modelled; B1 shows why the context forward is needed, and
  it is a per-class rule.
- Packets of more than two beats that complete, and aborts other than after
  a middle beat. The open packet's middle cells are modelled only in cut
  packets.
- The scheduler's policy, pause and shapers, and the output FIFOs. A port
  chooses as soon as it can and only port 0 can be held back.
- The length of a run of writes to one bank. A counter of consecutive
  writes to one bank made the state space too large for the five-minute
  limit, and it is not in the committed model. The specification must
  still derive and state the run bound with the cap, and the buffer's
  testbench must measure the longest run in the lined-up-tails case of
  the plan.
- Progress. A liveness property (from every reachable state, a path
  empties the pipeline, the queues and the discard chain) was written and
  run. rumur explored all 2.4 million states of an earlier version with the same sizes, but its liveness proof did not
  finish within the five-minute limit, so the property is not in the
  committed model. That a waiting port or the walker is always served
  again is therefore not checked by the model, and the queue manager's
  testbench must check it with a cycle watchdog.
- Reset in the middle of traffic, the byte count of a last cell, TKEEP
  and MAX_LEN.
