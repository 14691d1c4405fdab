Flit link synthesis and layout
==============================

``make flink-synth`` synthesizes the whole flit link, ``pal_flink`` from
``rtl/pal_flink.f``, at the slow ASAP7 corner with the bridge's
constraints (``syn/pal_bridge.sdc``, described under Constraints in the
bridge's synthesis and layout guide) and the bridge's cell and macro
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
     - 127.0
   * - Worst path slack before buffering
     - -199.2
   * - Total negative slack before buffering
     - -18,804.9
   * - Cells
     - 94,232
   * - Registers
     - 15,362
   * - Cell area
     - 47,345.5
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
     - 259.9
   * - ``u_enc``
     - 1,032.2
   * - ``u_lnk``
     - 297.5
   * - ``u_rpl``
     - 151.5
   * - ``u_rx``
     - -199.2
   * - ``u_tx``
     - 432.4

The worst path, on the layout estimate and before buffering alike, runs
from link control's ``fk_active`` register through the encoder's choice
at a flit boundary into the entries of the receive sequencer's NAK queue
(``u_rx.u_nakq``), which the choice pops. It is 33 cells deep and misses
by 199.2 ps before buffering, because a net of the encoder's boundary
logic on that path drives 88 pins before any buffer is placed. The figures move by a hundred ps or
more between runs on nearly the same RTL. The run before the last change
to link control met the layout estimate by 51.0 ps and missed by 166.7
ps before buffering, on a path from the ACK_BOUND register through the
encoder's ack wait compare and the same choice. The worst path of link
control itself starts at the APB address. Every unit laid out alone meets
timing at both corners.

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

The whole flit link has 94,232 cells after ``make flink-synth``, past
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

The corner report and the check are those of the bridge's units (Layout
in the bridge's synthesis and layout guide), so a unit passes only with no
negative setup, hold, recovery or removal slack at the slow (WC) and fast
(BC) corners. The expected macros of each unit are in ``flink.mk``
(``FL_SYN_MACROS_<unit>``).

Layout results
--------------

Measured by ``make flpnr-<unit>`` for each of the six units
(``SYN_THREADS=2``, and 4 for ``lnk``), on the RTL in this tree and with
the constraints and settings in ``syn/``. ``enc`` was laid out before the
last two changes to link control, and ``dec``, ``tx``, ``rpl`` and ``rx``
before those and the last change to the encoder. None of these changes
touched their RTL or a file they include. Cells are the
standard cells after layout, with buffers and tap cells. Slack is in ps,
area in um2.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Cell area
     - Macros
     - Die area
     - Utilization
   * - ``enc``
     - 6,233
     - 767.8
     - 0
     - 2,775.1
     - 25%
   * - ``dec``
     - 59,146
     - 7,804.5
     - 0
     - 18,445.4
     - 40%
   * - ``lnk``
     - 5,296
     - 670.3
     - 0
     - 1,851.5
     - 40%
   * - ``tx``
     - 32,037
     - 4,268.0
     - 0
     - 9,973.8
     - 40%
   * - ``rpl``
     - 11,267
     - 814.3
     - 4 ``fakeram7_256x256``, 2 ``fakeregfile_128x64``
     - 31,456.6
     - 40%
   * - ``rx``
     - 26,170
     - 2,601.3
     - 8 ``fakeram7_256x256``
     - 61,697.1
     - 40%

Slack of each check at each corner, the worst over every path of the unit:

.. list-table::
   :header-rows: 1

   * - Unit
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Recovery WC
     - Recovery BC
     - Removal WC
     - Removal BC
   * - ``enc``
     - 419.4
     - 951.8
     - 27.8
     - 18.8
     - 1,801.8
     - 1,895.1
     - 63.4
     - 37.1
   * - ``dec``
     - 821.6
     - 1,437.7
     - 51.4
     - 18.6
     - 1,542.1
     - 1,770.6
     - 126.6
     - 60.5
   * - ``lnk``
     - 647.8
     - 1,328.4
     - 43.1
     - 27.0
     - 1,771.7
     - 1,873.4
     - 50.3
     - 38.0
   * - ``tx``
     - 824.3
     - 1,172.4
     - 58.5
     - 24.5
     - 1,634.6
     - 1,817.8
     - 87.3
     - 48.0
   * - ``rpl``
     - 633.1
     - 1,335.1
     - 54.4
     - 31.7
     - 1,498.0
     - 1,730.9
     - 151.1
     - 87.2
   * - ``rx``
     - 862.7
     - 1,449.2
     - 75.8
     - 27.1
     - 1,286.3
     - 1,637.6
     - 193.0
     - 98.4

Routing, the earliest change of an output to a neighbouring unit at the
fast corner, and the proof:

.. list-table::
   :header-rows: 1

   * - Unit
     - Nets routed
     - DRC
     - Unit output BC
     - Equivalence
     - Wall time
     - Result
   * - ``enc``
     - 7,396 of 7,396
     - 0
     - 112.5
     - Equal
     - 1 min
     - PASS
   * - ``dec``
     - 65,212 of 65,212
     - 0
     - 154.8
     - Equal
     - 10 min
     - PASS
   * - ``lnk``
     - 5,151 of 5,151
     - 0
     - 108.1
     - Equal
     - 1 min
     - PASS
   * - ``tx``
     - 34,150 of 34,150
     - 0
     - 149.4
     - Equal
     - 7 min
     - PASS
   * - ``rpl``
     - 9,181 of 9,181
     - 0
     - 181.4
     - Equal
     - 6 min
     - PASS
   * - ``rx``
     - 24,730 of 24,730
     - 0
     - 210.1
     - Equal
     - 3 min
     - PASS

No unit has an antenna violation. The equivalence proof starts both
designs from a reset of two cycles and pairs no registers. The wall time
is that of the make target, synthesis and the proof included, with two
layouts running at a time on a shared machine.

The worst setup path of the encoder, the decoder, the transmit interface
and link control starts at an input port, because each unit alone sees a
fifth of the period outside every port. In link control it runs from
``fr_unacked`` into the TX_LOST counter. In the encoder it also ends at
an output (``fk_ack_bound`` to ``fe_nak_take``), and in the whole block
that path runs from a register of the link controller through the
encoder to the NAK queue of the receive sequencer. The unit layouts time
such a path only against the port budgets of each unit, and no layout
times it end to end. The synthesis of the whole block times it with the layout
estimate (``make flink-synth`` above).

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
