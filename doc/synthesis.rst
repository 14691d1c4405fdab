Synthesis and layout
====================

The bridge is synthesized for ASAP7 at the slow corner (RVT cells, SS NLDM
libraries) with one clock of 2.5 ns. The cell stores, link tables and
descriptor rings are mapped by the RAM wrappers to the kit's
``fakeram7_256x256`` and ``fakeregfile_128x64`` macros, which are kept as
black boxes with their own Liberty timing. The tool flow itself (which
program runs each step, with its options) is in ``tools/``; this page covers
what you run and what you get.

Running synthesis
-----------------

``FLOW_HOME`` must point to OpenROAD-flow-scripts, whose ASAP7 platform holds
the Liberty and LEF files. Then run:

.. code-block:: sh

   make synth              # the full design, top pal_bridge
   make synth-pack         # one unit alone (adm, pack, rpl, rxchk, coal, rxbuf, lnk)
   make synth-units        # every unit alone, then a count of failures

Each run writes to ``build/syn/<top>/``:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``<top>.v``
     - Gate netlist, with registers in the polarity of the RTL
   * - ``summary.txt``
     - The figures below, and PASS or FAIL
   * - ``paths.txt``
     - The ten worst setup paths
   * - ``unit_slack.txt``, ``unit_paths.txt``
     - Worst setup slack and its path for each top-level instance
   * - ``results.txt``, ``area.txt``, ``cells.txt``
     - Cell count, registers, area and cell usage
   * - ``macros.txt``
     - Macro count by kind
   * - ``estimate.txt``
     - The latest paths with the layout estimate
   * - ``stages/``
     - Intermediate netlists that guide the equivalence check

The summary prints the worst slack, the total negative slack, the cell count,
the area and the macro count. It fails when a report is missing or cannot be
parsed, when the macro count differs from the expected one, or when the worst
slack is negative.

Two slack figures are printed. The worst slack is timed with the synthesis
estimate of the layout (wire loads, clock tree and the buffers that layout
adds on wide fan-outs), and it is the one that passes or fails the run. The
path reports are timed with an ideal clock and with no buffers on wide
fan-outs, so their slack is lower. They are printed to show which paths are
closest, and they are not the sign-off figure, which comes from layout.

Note that when one path misses the clock by far, synthesis stops optimising
the rest of the design for the clock, and every other figure of that run is
then pessimistic. Mend the worst path first.

Expected macros
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Top
     - ``fakeram7_256x256``
     - ``fakeregfile_128x64``
   * - ``pal_bridge``
     - 24
     - 9
   * - ``pal_adm``
     - 16
     - 4
   * - ``pal_rxbuf``
     - 8
     - 2
   * - ``pal_rpl``
     - 0
     - 3

The transmit store has 8 banks of two 256 x 256 macros and the receive store
has 4. The 2,048-entry and 1,024-entry link tables pack four 12-bit entries in
each 64-bit register-file row (4 and 2 macros). The descriptor ring takes two
register files side by side and the walk ring one.

Constraints
-----------

The constraints are in ``syn/pal_bridge.sdc``, and the bridge, the flit
link and the traffic manager share them for synthesis and layout, whole or
unit by unit. They name only ``clk`` and ``rst_n``, and they sort the other
inputs by name.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Constraint
     - Value
     - Reason
   * - Clock ``clk``
     - 2,500 ps
     - 400 MHz, shared with the PHY parallel interface
   * - Setup uncertainty
     - 50 ps
     - Clock jitter
   * - Hold uncertainty
     - 10 ps
     - Clock jitter at the fast corner
   * - Input and output delay, maximum
     - 500 ps
     - A fifth of the period is left to the logic outside the port
   * - Output delay, minimum
     - 50 ps
     - Earliest change after the clock edge, for hold
   * - Input delay of a block input, minimum
     - 50 ps
     - Earliest change after the clock edge, for hold
   * - Input delay of a unit input, minimum
     - 100 ps
     - Earliest change of a neighbouring unit's output, below
   * - Input delay of ``rst_n``, in layout
     - 500 ps maximum, 50 ps minimum
     - The release is synchronous to ``clk``, and recovery and removal are
       checked at every reset pin
   * - False path from ``rst_n``, in synthesis
     - All paths
     - Before placement the reset net is one unbuffered tree, so only data
       pins are timed
   * - Driving cell of every input but ``clk``
     - ``BUFx2_ASAP7_75t_R``
     - A typical driver on the die
   * - Output load
     - 4 fF
     - A few gate inputs and a short wire

The times are in picoseconds and the loads in femtofarads, the units of the
ASAP7 Liberty files. In layout, every input except ``clk`` and every
output has both a minimum and a maximum delay. In synthesis, ``rst_n`` has
neither.

A block input is an input whose name matches one of these patterns, which
cover the ports of ``pal_bridge``, ``pal_flink`` and ``pal_tm`` as they
appear on each unit:

.. code-block:: text

   s_axis_*  m_axis_*  m_xoff  phy_*  psel  penable  pwrite  paddr  pwdata  pause

Every other input of a unit is driven by a neighbouring unit, and its name
begins with that unit's prefix (``lk_``, ``rc_`` or ``fk_``, for example).
The one exception is the coalescer's ``phy_tx_flit_start``, which is the
packer's output of that name. It is a register output, which changes no
earlier than the packer's clock latency (88.4 ps at the fast corner in
its layout), so the 50 ps of a block input holds for it.
Such an input changes no earlier than the neighbour's outputs, and most of
that time is the neighbour's clock tree, which a unit laid out alone does
not see. The layout check prints the earliest change of a unit's outputs to
its neighbours at each corner (``unit output BC`` in ``check.txt``), and it
fails the unit if that comes earlier than the 100 ps minimum delay of unit
inputs. For that figure, an output whose name matches an input pattern
above or ``die_credit_*``, ``prdata``, ``pready``, ``pslverr``, ``irq`` or
``xoff`` is a block output, and every other output drives a neighbouring
unit. A whole block has only block inputs. If you add a block port, give
it a name that matches a pattern, or it is timed as a unit input.

The release of ``rst_n`` must reach the block's port between 50 ps and
500 ps after a rising edge of ``clk``, as from a reset synchronizer clocked
by ``clk``. Its assertion is asynchronous and needs no timing. Synthesis
leaves ``rst_n`` untimed, and the layout flow sets the environment variable
``TIME_RESET`` to 1 (``syn/config.mk``), with which the constraints give
``rst_n`` its input delays. The layout then buffers the reset net, repairs
recovery and removal with the data paths, and checks them at both corners.

A unit synthesized alone sees the same 500 ps maximum delay on every
input. An input driven by a neighbouring unit's flip-flop arrives far
earlier inside the full design, so the figures of a unit alone are
pessimistic for paths that start at such an input.

Layout
------

``make pnr`` takes each unit through synthesis, placement, clock tree, routing
and the final reports of OpenROAD-flow-scripts, then checks the result and
proves the routed netlist equal to the RTL.

.. code-block:: sh

   make pnr                # every unit, then a count of failures
   make pnr-coal           # one unit

``make pnr`` lays out the flit link's units first (``make flink-pnr``, in
the flit link synthesis and layout guide), and a failure there stops it
before the bridge's units unless you add ``-k``.

The full design has about 147,000 cells, past the 40,000 at which the
requirements allow a smaller layout, so the layout runs unit by unit from one
configuration (``syn/config.mk``) and the same constraints. ``adm`` and
``rxbuf`` are each past 40,000 cells as well, and the sizes are set in the
shared parameter file, so they are laid out at full size. A unit's layout is
in ``build/syn/pnr/pal_<unit>/``, with ``check.txt``, ``corners.txt`` and the
equivalence run in ``eqc/``.

The configuration reads the two macro LEF and Liberty files, signs off at the
slow (WC) and fast (BC) corners, keeps a 2 um halo round each macro and allows
the macros' empty GDS cells. ``syn/macro_place.tcl`` places the register
files in one row along the top of the core, a channel apart, with each pin
edge between two M5 power stripes. Left to the macro placer, the four link
table register files of ``adm`` were grouped with their pin edges facing and
one edge under a stripe, and routing ended with about 700 DRC violations.
The replay controller's core is widened for the row (below), because at
40% the macro placer put a register file's pin edge under a stripe and
routing left 478 violations. Hold is repaired with a 20 ps margin,
because without it a cell-store macro data pin of ``rxbuf`` ended 3.5 ps
short at the fast corner.

The layout flow reports one worst setup and one worst hold slack over both
corners. After the flow, the router's timer reads the routed design and its
parasitics once more (``syn/corner_slack.tcl``) and writes to
``corners.txt`` the worst setup, hold, recovery and removal slack of each
corner, the clock latency, and the earliest change of an output to a
neighbouring unit. The check (``syn/pnr_check.py``) fails unless every net
is routed, the router reports no DRC or antenna violation, and none of the
four slacks is negative at the slow (WC) or fast (BC) corner. It also fails
when an output to a neighbouring unit changes earlier than the minimum
delay of unit inputs, when a report, a section of ``corners.txt`` or a
figure is missing, or when the count of a macro kind in the routed netlist
differs from the expected one.

Gate-level simulation
---------------------

The synthesized netlist of the full design is simulated with the kit's
ASAP7 cell models (``platforms/asap7/verilog/stdcell`` under ``FLOW_HOME``,
read where they lie) and the project's own macro models. The cells run
without their specify blocks, so they have no delays and no timing checks.
The simulation is four-state and no initial value is set, so every flop,
macro word and register starts unknown (X).

.. code-block:: sh

   make gls                # both runs below
   make gls-test           # one top-level test on the netlist (GLS_TEST, default smoke)
   make gls-reset          # reset from X, every control output checked

``make gls`` runs the flit link's gate-level runs (``make flink-gls``) ahead
of these two.

The netlist is the one that ``make synth`` writes to
``build/syn/pal_bridge/pal_bridge.v``. It is reused unless a file under
``rtl/``, the constraints or the synthesis script is newer, and then it is
synthesized again with the same settings. That rebuild prints no timing
summary, so run ``make synth`` for the figures. Logs are written to
``build/gls/``.

The top-level run takes the testbench of ``dv/top`` with the netlist in place
of the RTL (``dv/gls/files.f``). The RTL checkers are not bound, because they
name signals inside the design. It passes when the test prints its PASS line
and the simulator exits without error.

The reset run (``dv/gls/reset_x.sv``) connects two netlist bridges, wired
by the same ``dv/top/pal_bridge_pair.sv`` as the top-level bench, through a
short channel and drives every input to a known value from time 0. It holds
``rst_n`` low for 8 cycles, keeps the link down for 300 cycles after the
release, then raises ``phy_link_up``, reads STATUS over APB until both sides
are ACTIVE and sends 16 single-beat packets each way. From the release to
the end, every cycle is checked at the falling clock edge. The test fails on
an X or Z on any of these outputs of either bridge:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Outputs
   * - Ingress
     - ``s_axis_tready``, ``die_credit_valid``, ``die_credit_class``
   * - Egress
     - ``m_axis_tvalid``, ``m_axis_tid``, ``m_axis_tlast``, ``m_axis_tuser``
   * - PHY
     - ``phy_tx_valid``, ``phy_tx_flit_start``, ``phy_retrain_req``
   * - APB and interrupt
     - ``pready``, ``pslverr``, ``irq``

The data buses (``m_axis_tdata``, ``phy_tx_data``, ``prdata``) are counted
but not checked, because the design does not reset its data paths. The run
also fails if the bridges do not reach ACTIVE within 2,000 cycles, if a
delivered packet differs from the one sent, or if a packet is missing at the
end. A flop cell and a register-file model with their clocks held low must
read X at time 0, so a run that starts from known values fails.

Note that the check was seen to fail on a copy of the netlist in which the
reset of the ``phy_retrain_req`` register had been removed. Every cycle
after the release was then counted as a failure, and the top-level test
failed as well.

Gate-level results on the netlist of the RTL in this tree (148,126 cells,
26,311 registers, 33 macros), seed 1:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Figure
     - Value
   * - Top-level test ``smoke``
     - PASS, 4,447 cycles, 2,511 cells A to B and 2,507 cells B to A
   * - Control outputs unknown in reset
     - None, from the first sampled cycle
   * - Cycles checked after the release
     - 789
   * - Cycles with an unknown control output
     - 0 on either bridge
   * - Both bridges ACTIVE
     - About 60 cycles after link up
   * - Packets delivered
     - 16 of 16 each way
   * - ``phy_tx_data`` unknown
     - 308 cycles, until the link is up
   * - ``m_axis_tdata`` unknown
     - 400 cycles, until the first delivery
   * - ``prdata`` unknown
     - 0 cycles
   * - Valid PHY beats with unknown data
     - 0
   * - Result
     - PASS

No X that reached an output came from a macro model or a cell model. The
unknown data on ``m_axis_tdata`` is the read register of the cell-store
macro model, which starts X like the macro itself, and it appears only
while ``m_axis_tvalid`` is low. The runs used the typical-corner cell models,
the only ones in the kit, which have the same function as the slow-corner
libraries of synthesis.

What the gate-level runs do not cover: delays from layout (no SDF), the
routed netlists, seeds and tests other than the ones above, a reset while
traffic is flowing, and a reset of one bridge alone.

Results
-------

Every figure below was measured on the RTL in this tree. Slack is in ps
and area in um2. Synthesis slack is the gated figure, with the layout
estimate.

Synthesis, full design (``make synth``):

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Worst slack
     - 75
   * - Worst path slack before buffering
     - -140.6
   * - Total negative slack before buffering
     - -645.2
   * - Cells
     - 148,126
   * - Registers
     - 26,311
   * - Cell area
     - 89,344.5
   * - Macros
     - 24 ``fakeram7_256x256``, 9 ``fakeregfile_128x64``
   * - Result
     - PASS

Before buffering, paths of the replay controller, the admission unit and
the receive buffer miss the clock:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Slack
     - Path
   * - -140.6
     - From the replay controller's next sequence number
       (``u_rpl.next_seq``) through the window check and the packer's
       choice at a boundary to the register that qualifies the packer's
       take (``u_rpl.take_ok_s1``), 31 cells deep
   * - -30.6
     - Within the list lengths of the transmit cell queue
       (``u_adm.u_queue.list_len``), 38 cells deep
   * - -26.3
     - From the admission accounting's frees (``u_adm.u_acct.frees``) to
       its free pool (``u_adm.u_acct.free_pool``), 38 cells deep
   * - -17.8
     - Within the list lengths of the receive cell queue
       (``u_rxbuf.u_queue.list_len``), 37 cells deep

On the layout estimate the worst path runs from the head-cache counts to
the list lengths of the transmit cell queue (``u_adm.u_queue.cache_count``
to ``u_adm.u_queue.list_len``). The margin of 75 ps on the estimate misses
the aim of 125 ps (5% of the period). The figures move by a hundred ps
or more between runs on nearly the same RTL, because synthesis
restructures the design differently each time.

Synthesis of each unit alone (``make synth-units``):

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack
     - Path slack before buffering
     - Cells
     - Area
     - Macros
     - Result
   * - adm
     - 25
     - -135.6
     - 48,832
     - 51,606.5
     - 20
     - PASS
   * - pack
     - 390
     - 441.2
     - 24,616
     - 3,674.1
     - 0
     - PASS
   * - rpl
     - 13
     - -168.7
     - 1,142
     - 992.8
     - 3
     - PASS
   * - rxchk
     - 622
     - 679.3
     - 18,185
     - 2,721.5
     - 0
     - PASS
   * - coal
     - 151
     - 127.7
     - 3,957
     - 601.1
     - 0
     - PASS
   * - rxbuf
     - 19
     - -101.4
     - 42,178
     - 28,964.4
     - 10
     - PASS
   * - lnk
     - 519
     - 384.1
     - 5,966
     - 930.5
     - 0
     - PASS

The admission unit's worst paths, by the estimate and before buffering,
lie in the cell queue's list lengths (``u_queue``), and the accounting's
own worst path before buffering has -33.6 ps of slack. The replay
controller's worst path alone runs from ``rc_ack_seq`` to the register
that qualifies the packer's take. In the full design, where the ports see
their real neighbours, that path runs on through the packer's choice, as
given above. ``adm``, ``rpl``, ``rxchk`` and ``rxbuf`` were synthesized
alone before the last changes to the packer, the coalescer and link
control, and ``pack`` and ``coal`` before the last change to link
control. None of these changes touched their RTL. ``lnk`` was measured
again with ``make synth-lnk``, and its worst path alone runs from
``paddr`` to the register block's error flag (``u_regs.error_s1``).

Layout of each unit, measured by ``make pnr-<unit> SYN_THREADS=2`` for
each of the seven units, on the RTL in this tree and with the constraints
and settings in ``syn/``. ``adm``, ``rpl``, ``rxchk`` and ``rxbuf`` were
laid out before the last changes to the packer, the coalescer and link
control, and ``pack`` and ``coal`` before the last change to link
control. None of these changes touched their RTL or the shared files.
Cells are the standard cells after layout, buffers and tap cells included.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Cell area
     - Macros
     - Die area
     - Utilization
   * - adm
     - 91,546
     - 9,213.0
     - 16 ``fakeram7_256x256``, 4 ``fakeregfile_128x64``
     - 212,824.0
     - 25%
   * - pack
     - 33,521
     - 4,348.9
     - 0
     - 9,967.8
     - 40%
   * - rpl
     - 3,900
     - 283.8
     - 3 ``fakeregfile_128x64``
     - 9,165.8
     - 12%
   * - rxchk
     - 25,540
     - 3,278.6
     - 0
     - 7,479.5
     - 40%
   * - coal
     - 5,070
     - 676.4
     - 0
     - 1,828.9
     - 40%
   * - rxbuf
     - 75,737
     - 8,966.7
     - 8 ``fakeram7_256x256``, 2 ``fakeregfile_128x64``
     - 75,443.1
     - 40%
   * - lnk
     - 7,655
     - 1,041.7
     - 0
     - 2,728.1
     - 40%

The core utilization of each unit is set in ``syn/config.mk``. The
admission unit's register files congest routing, so it is laid out at
25%: global routing fails at 40%, and at 30% detailed routing left five
violations in one spot. The replay controller is laid out at 12%, so
that its core is wide enough for the row of register files.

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
   * - adm
     - 436.1
     - 1,330.6
     - 48.2
     - 13.5
     - 681.1
     - 1,371.2
     - 232.8
     - 105.5
   * - pack
     - 796.7
     - 1,415.6
     - 53.2
     - 20.2
     - 1,581.9
     - 1,799.4
     - 137.5
     - 63.9
   * - rpl
     - 349.5
     - 1,169.7
     - 43.9
     - 16.2
     - 1,853.3
     - 1,911.7
     - 78.2
     - 50.5
   * - rxchk
     - 927.4
     - 1,471.1
     - 54.9
     - 21.5
     - 1,815.2
     - 1,893.6
     - 72.3
     - 44.6
   * - coal
     - 679.0
     - 1,340.2
     - 55.2
     - 27.2
     - 1,725.7
     - 1,852.2
     - 74.8
     - 45.4
   * - rxbuf
     - 862.0
     - 1,460.4
     - 56.7
     - 12.1
     - 1,023.3
     - 1,515.9
     - 207.2
     - 93.0
   * - lnk
     - 740.7
     - 1,381.4
     - 52.2
     - 29.2
     - 1,560.9
     - 1,771.2
     - 70.7
     - 46.5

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
   * - adm
     - 78,670 of 78,670
     - 0
     - 242.4
     - Equal
     - 12 min
     - PASS
   * - pack
     - 36,228 of 36,228
     - 0
     - 158.2
     - Equal
     - 4 min
     - PASS
   * - rpl
     - 2,370 of 2,370
     - 0
     - 124.3
     - Equal
     - 1 min
     - PASS
   * - rxchk
     - 28,012 of 28,012
     - 0
     - 143.3
     - Equal
     - 3 min
     - PASS
   * - coal
     - 5,085 of 5,085
     - 0
     - 105.7
     - Equal
     - 2 min
     - PASS
   * - rxbuf
     - 73,102 of 73,102
     - 0
     - 233.3
     - Equal
     - 13 min
     - PASS
   * - lnk
     - 7,336 of 7,336
     - 0
     - 118.9
     - Equal
     - 1 min
     - PASS

No unit has an antenna violation. The wall time is that of the make
target, synthesis and the proof included. The admission unit and link
control were laid out alone and the others two at a time, on a shared
machine.

What was not run: a layout of the full design in one piece, a layout at
reduced size, an equivalence check of the full synthesized netlist, and DRC
and LVS outside the router.
