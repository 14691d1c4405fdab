Traffic manager synthesis
=========================

``make tm-synth`` synthesizes the whole traffic manager, ``pal_tm`` from
``rtl/pal_tm.f``, at the slow ASAP7 corner with the bridge's constraints
(``syn/pal_bridge.sdc``, described under Constraints in the bridge's
synthesis and layout guide), the bridge's cell and macro libraries and the
library of the 256 x 32 side macro. It prints the same summary as the
bridge's ``make synth`` and fails when the layout estimate misses the
clock or the macro counts differ from the expected ones in ``tm.mk``.
``make tmsynth-UNIT`` synthesizes one unit alone in the same way.

Each of the 16 banks of the cell buffer maps to two ``fakeram7_256x256``
macros for its data and one ``fakeram7_256x32`` macro for its side field.
The port FIFOs (4 cells of 512 bits per port), the free bitmaps, the queue
table and the shaper settings stay in flip-flops.

Results
-------

Measured by ``make tm-synth`` on the RTL in this tree. Slack is in ps and
area in um2.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Worst slack, layout estimate
     - 17.0
   * - Worst path slack before buffering
     - -65.6
   * - Total negative slack before buffering
     - -1,048.3
   * - Cells
     - 227,698
   * - Registers
     - 40,443
   * - Cell area
     - 126,002.6
   * - Macros
     - 32 ``fakeram7_256x256``, 16 ``fakeram7_256x32``
   * - Result
     - PASS

Worst slack of each unit before buffering:

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack
   * - ``u_in``
     - 143.0
   * - ``u_adm``
     - -26.5
   * - ``u_buf``
     - 54.3
   * - ``u_qm``
     - 275.4
   * - ``u_sch``
     - -65.6
   * - ``u_out``
     - 717.9
   * - ``u_regs``
     - 638.3

The block meets the clock on the layout estimate, with a margin of 17 ps.
Before buffering, the worst path runs from a class's QUANTUM register
through the deficit round robin's refill test and choice to the register
that holds the proposed queue's head (``u_sch``), 48 cells deep. The
paths that were worst before were pipelined in the RTL:

* A port's next read is granted from a register that its read's return
  loads, not in the return cycle, so no path runs from the read data to
  the next grant. A port reads one cell every four cycles.
* Each read's port is known from the engine's own grants two cycles
  before, and both reads are picked by find-first-set from a registered
  order mask, with the bank compares of every port pair ahead of the
  first pick.
* A port's next packet is committed in the cycle after its last read
  returns, with the proposed queue's head kept in a register beside the
  proposal.
* The shapers refill beside their charge adder, and a bucket's tokens are
  tested from the register.
* The allocator's bank pick uses find-first-set from a registered order
  mask, and the reserved counts and the shared pool form both outcomes of
  a take or a charge ahead of the late select.
* The ingress names the bank it will write from a stage 2 register.

The figures move by tens of ps between runs on nearly the same RTL. Over
the eleven runs made while these paths were pipelined, the layout
estimate lay between +2 and +97 ps and the worst path before buffering
between -9.2 and -316.7 ps. No layout of the block has been made.
