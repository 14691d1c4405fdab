Flit link synthesis
===================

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

Measured on the RTL in this tree. Slack is in ps and area in um2.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Worst slack, layout estimate
     - 363
   * - Worst path slack before buffering
     - 80.9
   * - Total negative slack before buffering
     - 0
   * - Cells
     - 94,111
   * - Registers
     - 15,331
   * - Cell area
     - 47,326.2
   * - Macros
     - 12 ``fakeram7_256x256``, 2 ``fakeregfile_128x64``
   * - Result
     - PASS

Worst slack of each unit before buffering:

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack
   * - ``u_dec``
     - 203.4
   * - ``u_enc``
     - 941.0
   * - ``u_lnk``
     - 421.1
   * - ``u_rpl``
     - 99.9
   * - ``u_rx``
     - 80.9
   * - ``u_tx``
     - 328.4

The worst paths run from the receive sequencer's E through 30 levels into
its NAK queue entries (``u_rx.u_nakq.q_live`` and ``q_end``). Before the
hole timer's run search and the missing runs were registered ahead of the
NAK queue, the same path missed by 248 ps before buffering, and the replay
controller's presented flit missed by 168 ps (Receive sequencer and Replay
controller in the flit link architecture).

Not run: a layout of the flit link, an equivalence check of its netlist,
and gate-level simulation.
