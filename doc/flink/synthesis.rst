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
     - 20.0
   * - Worst path slack before buffering
     - 72.1
   * - Total negative slack before buffering
     - 0
   * - Cells
     - 94,168
   * - Registers
     - 15,343
   * - Cell area
     - 47,324.6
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
     - 83.3
   * - ``u_enc``
     - 930.3
   * - ``u_lnk``
     - 209.1
   * - ``u_rpl``
     - 232.0
   * - ``u_rx``
     - 72.1
   * - ``u_tx``
     - 127.1

On the layout estimate the worst paths start at the flush register of
link control and run through its buffer tree, which reaches over 200
pins, into the lost-flit counters of the register block. Before buffering
the worst paths run from the encoder's idle count through the boundary
choice into the NAK queue entries of the receive sequencer
(``u_rx.u_nakq.q_end``). The RTL before the retrain go-back and link-fall
changes gave 363 ps on the layout estimate and 80.9 ps before buffering
with the same command, and its flush register drove 14 pins before the
tree against 32 here. Runs on the intermediate RTL of those changes gave
214 ps and 88 ps on the layout estimate, each time on a path from the
flush register, so that figure moves by a few hundred ps with how the
flush net is buffered. Before the hole
timer's run search and the missing runs were registered ahead of the NAK
queue, the path from E missed by 248 ps before buffering, and the replay
controller's presented flit missed by 168 ps (Receive sequencer and Replay
controller in the flit link architecture).

Not run: a layout of the flit link, an equivalence check of its netlist,
and gate-level simulation.
