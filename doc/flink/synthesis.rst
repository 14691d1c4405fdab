Flit link synthesis and layout
==============================

``make flink-synth`` synthesizes the whole flit link, ``pal_flink`` from
``rtl/pal_flink.f``, at the slow ASAP7 corner with the bridge's
constraints (``syn/pal_bridge.sdc``: one 400 MHz clock, a fifth of the
period outside the block on each port) and the bridge's cell and macro
libraries. It prints the same summary as the bridge's ``make synth`` and
fails when the layout estimate misses the clock or the macro counts differ
from the expected ones in ``flink.mk``. ``make flsynth-UNIT`` synthesizes
one unit alone in the same way.

The replay buffer maps to four ``fakeram7_256x256`` macros and its payload
shares to two ``fakeregfile_128x64`` register files, and the receive
buffer to eight ``fakeram7_256x256`` macros. The two-flit input buffer of
the transmit interface holds 4,096 bits and stays in flip-flops.

Results
-------

Measured by ``make flink-synth`` on the RTL in this tree. Slack is in ps
and area in um2.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Worst slack, layout estimate
     - 281.0
   * - Worst path slack before buffering
     - 150.1
   * - Total negative slack before buffering
     - 0
   * - Cells
     - 94,092
   * - Registers
     - 15,347
   * - Cell area
     - 47,326.3
   * - Macros
     - 12 ``fakeram7_256x256``, 2 ``fakeregfile_128x64``
   * - Result
     - PASS

Worst slack of each unit before buffering, from the same run:

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack
   * - ``u_dec``
     - 315.7
   * - ``u_enc``
     - 1,022.1
   * - ``u_lnk``
     - 365.7
   * - ``u_rpl``
     - 237.8
   * - ``u_rx``
     - 150.1
   * - ``u_tx``
     - 422.9

On the layout estimate the worst paths run from the beat count of the
transmit interface's input stage (``u_tx.u_ctl.in_beat_q``) through the
write enables of its two-flit buffer (``u_tx.u_buf``), each of which
drives about 100 pins. Before buffering the worst paths run from the
receive sequencer's E (``u_rx.expected``) into the entries of its NAK
queue (``u_rx.u_nakq.q_live`` and ``q_first``). No path from a flush
register is among the four worst of the estimate or the ten worst before
buffering.

Link control holds the flush in five equal registers, one for its
register block and one for each unit that reads it (Link control in the
flit link architecture). The largest of these nets is the receive
sequencer's, with 320 pins behind its buffers. With a single flush
register the one net reached 437 pins, and the paths from it into the
lost-flit counters of the register block left 20.0 ps on the layout
estimate with the same command. The worst path of that build before
buffering, 72.1 ps, ran from the encoder's idle count through the
boundary choice into the NAK queue. The RTL before the retrain go-back
and link-fall changes, which also had a single flush register, gave
363 ps on the layout estimate and 80.9 ps before buffering. Before the hole timer's run
search and the missing runs were registered ahead of the NAK queue, the
path from E missed by 248 ps before buffering, and the replay
controller's presented flit missed by 168 ps (Receive sequencer and Replay
controller in the flit link architecture).

Layout
------

``make flink-pnr`` takes each unit of the flit link through synthesis,
placement, clock tree, routing and the final reports of
OpenROAD-flow-scripts, checks the result and proves the routed netlist
equal to the unit's RTL. ``make flpnr-UNIT`` does the same for one unit
(``enc``, ``dec``, ``lnk``, ``tx``, ``rpl`` or ``rx``). ``make pnr`` runs
``flink-pnr`` ahead of the bridge's units, so a failing flit link unit
stops it unless you add ``-k``.

.. code-block:: sh

   make flink-pnr SYN_THREADS=4     # every unit, then a count of failures
   make flpnr-dec SYN_THREADS=4     # one unit

``SYN_THREADS`` sets the threads of synthesis and the cores of the layout
flow, and it defaults to every core of the machine.

The whole flit link has 94,092 cells after ``make flink-synth``, past
the 40,000 at which the requirements allow a smaller layout, so it is
laid out unit by unit, with
the bridge's layout configuration (``syn/config.mk``) and constraints
(``syn/pal_bridge.sdc``). The decoder alone has 48,128 cells after
synthesis, and it is laid out whole at full size. A unit's layout is in
``build/syn/pnr/pal_fl_<unit>/``, with ``check.txt``, ``corners.txt`` and
the equivalence run in ``eqc/``.

Every unit is laid out at the configuration's 40% core utilization except
the encoder. It has 1,860 ports on 583 um2 of cells, and at 40% its die
edge holds only 1,692 pin places, so pin placement fails. It is laid out
at 25%. The replay controller's two register files are placed in a row by
``syn/macro_place.tcl`` as for the bridge, and the receive sequencer's
eight RAMs are left to the macro placer.

The layout flow reports one worst setup and one worst hold slack over both
corners. After the flow, the router's timer reads the routed design and
its parasitics once more (``syn/corner_slack.tcl``) and reports the slack
of each corner in ``corners.txt``. The check (``syn/pnr_check.py``) fails
unless every net is routed, the router reports no DRC or antenna
violation, and setup and hold slack are not negative at the slow (WC) and
fast (BC) corners. It also fails when the count of a macro kind in the
routed netlist differs from the one expected in ``flink.mk``
(``FL_SYN_MACROS_<unit>``), or when a report or a figure is missing.

Layout results
--------------

Measured by ``make flink-pnr SYN_THREADS=4`` on the RTL in this tree, with
the constraints and settings in ``syn/``. Cells are the standard cells
after layout, with buffers and tap cells. Slack is in ps, area in um2.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Cell area
     - Macros
     - Die area
     - Utilization
   * - ``enc``
     - 6,109
     - 755.9
     - 0
     - 2,764.9
     - 25%
   * - ``dec``
     - 55,053
     - 7,488.8
     - 0
     - 18,445.4
     - 40%
   * - ``lnk``
     - 5,003
     - 643.9
     - 0
     - 1,801.3
     - 40%
   * - ``tx``
     - 29,341
     - 4,048.2
     - 0
     - 9,973.8
     - 40%
   * - ``rpl``
     - 8,239
     - 557.6
     - 4 ``fakeram7_256x256``, 2 ``fakeregfile_128x64``
     - 31,456.6
     - 40%
   * - ``rx``
     - 22,794
     - 2,220.4
     - 8 ``fakeram7_256x256``
     - 61,692.6
     - 40%

Sign-off figures from the same run. Slack is the worst over every path of
the unit at that corner.

.. list-table::
   :header-rows: 1

   * - Unit
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Nets routed
     - DRC
     - Equivalence
     - Result
   * - ``enc``
     - 402.9
     - 947.3
     - 55.3
     - 20.1
     - 7,269 of 7,269
     - 0
     - Equal
     - PASS
   * - ``dec``
     - 1,035.1
     - 1,532.0
     - 50.5
     - 18.4
     - 61,112 of 61,112
     - 0
     - Equal
     - PASS
   * - ``lnk``
     - 718.2
     - 1,354.2
     - 70.3
     - 28.0
     - 4,843 of 4,843
     - 0
     - Equal
     - PASS
   * - ``tx``
     - 892.8
     - 1,180.6
     - 65.0
     - 24.1
     - 31,453 of 31,453
     - 0
     - Equal
     - PASS
   * - ``rpl``
     - 767.8
     - 1,372.9
     - 80.2
     - 28.4
     - 6,153 of 6,153
     - 0
     - Equal
     - PASS
   * - ``rx``
     - 858.9
     - 1,434.0
     - 75.6
     - 19.8
     - 19,481 of 19,481
     - 0
     - Equal
     - PASS

No unit has an antenna violation. The equivalence proof starts both
designs from a reset of two cycles and pairs no registers, so it also
covers the flush copies of link control, which stay as five registers
through layout. The run took 29 minutes of wall time on 4 cores of a
shared machine, beside the test runs, and the decoder and the receive
sequencer took about 7 minutes each.

In every unit the worst setup path starts at an input port, because each
unit alone sees a fifth of the period outside every port. In the encoder
and the transmit interface it also ends at an output (``fk_refresh`` to
``fe_nak_take``, and ``fk_window`` to ``s_axis_tready``). In the whole
block the first of these runs from a register of the link controller
through the encoder to the NAK queue of the receive sequencer. The unit
layouts time such a path only against the port budgets of each unit, and
no layout times it end to end. The synthesis of the whole block times it
with the layout estimate and meets the clock (``make flink-synth``
above).

Gate-level simulation
---------------------

The synthesized netlist of the whole flit link passes the top-level test
``smoke`` and leaves reset from X with every control output known. The
runs and their figures are in the flit link test plan (Gate-level runs).

What was not run
----------------

A layout of the whole flit link in one piece, a layout at reduced size,
an equivalence check of the whole synthesized netlist, DRC and LVS outside
the router, and gate-level simulation of the routed netlists.
