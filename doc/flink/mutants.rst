Flit link mutants
=================

The table ``dv/flink/mutants.tsv`` lists 30 one-line RTL faults in the
flit link's six units. They are deliberate test bugs: each is applied to a
copy of the tree under ``build/mutants/``, never to the design itself, and
the unit test named in its row must then fail. ``make flink-mutants`` runs
every row in parallel and prints one line per mutant and a final count,
and ``make mutants`` runs it after the bridge's table.

How rows are drawn
------------------

The rows are drawn by the bridge's script, ``scripts/mutants.py --block
flink draw``, with the same fixed operators and the same rules (see the
bridge's Mutants document). Each unit's share of five rows was drawn when
its own unit test first passed, and was committed before it was run. Each
share holds two or three control rows, and the table holds 15 of each
kind.

.. list-table::
   :header-rows: 1
   :widths: 12 18 20 50

   * - Rows
     - Unit
     - Test
     - Kinds
   * - 1 to 5
     - encoder
     - ``flunit-enc``
     - 2 control, 3 data
   * - 6 to 10
     - decoder
     - ``flunit-dec``
     - 3 control, 2 data
   * - 11 to 15
     - link control
     - ``flunit-lnk``
     - 3 control, 2 data
   * - 16 to 20
     - transmit interface
     - ``flunit-tx``
     - 2 control, 3 data
   * - 21 to 25
     - replay controller
     - ``flunit-rpl``
     - 3 control, 2 data
   * - 26 to 30
     - receive sequencer
     - ``flunit-rx``
     - 2 control, 3 data

Rows after the first run
------------------------

In the first run of each share, 28 rows were killed and two survived.
Both were in the encoder's control-flit timers, and both gave a new test
section in ``flunit-enc`` rather than a waiver.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Outcome
   * - 1
     - The idle count that times REFRESH was no longer restarted by a
       flush while the link stayed ACTIVE. The specification did not say
       whether a flush restarts that count. It now says that it does, and
       the encoder test checks the control flit after a flush at seven
       points of the interval. Killed.
   * - 3
     - The encoder kept an ack or NAK pending only while it was still
       presented. A NAK that the receive sequencer withdrew before it was
       sent then made no control flit due, against the specification's
       rule that counts ACK_BOUND from the first cycle anything was
       pending. The encoder test now withdraws a NAK after 1 to 29 cycles
       and checks the control flit. Killed.

No row is waived or proved equivalent. The rows are judged as the
bridge's Mutants document describes, and a kill must be a failure while
the test runs. The last run of the whole table (``scripts/mutants.py
--block flink run --jobs 2``) killed all 30 rows that way, and every row's
log shows the failure in its own named test. Row 28 is killed by the
receive sequencer's bound checker alone, whose assertion fails on every
write over a live buffer entry, while the testbench's own count of errors
stays at zero.

Rows 5 and 10 were drawn on the shift step of the GF(2^8) multiply, when
the encoder tail and the decoder's locator each had a copy of it. The
multiply now sits once in ``rtl/flink/include/pal_fl_gf.vh``, and both rows
point there, each still run against its own unit test. The two rows are
now the same fault on the same line, so the table holds 29 distinct
faults, and row 10's fault now also reaches the decoder's frame stage,
which includes the multiply too. Both were killed
again after the move, and so were the rows whose files changed with it,
with the retrain go-back and with the encoder's link-fall rule
(``scripts/mutants.py --block flink run --ids 1 2 3 4 5 9 10 11 12 13 14
15 21 22 23 24 25 --jobs 2``, 17 of 17 killed).

Link control's rows 11 to 15 were run again after the flush copies were
added to it (``scripts/mutants.py --block flink run --units lnk --jobs
2``), and all five were killed. Rows 12, 13 and 15 point to the lines to
which their text moved. Row 13's old and new text follow the wire that its
line tests, which was renamed from ``unacked_any`` to ``unacked_left`` when
it took in the ack of the retrain's own cycle. Its fault, a constant 0 made
1, is the same.

The encoder's rows 1 to 5 were run again after the encoder stopped
counting the ack of a muted flit as sent (``scripts/mutants.py --block
flink run --ids 1 2 3 4 5 --jobs 2``), and all five were killed. No
mutated line changed, and rows 1 to 4 point to the lines to which their
text moved.

The text of rows 6 and 25 occurs twice in their files (lines 59 and 65 of
the decoder's output stage, lines 387 and 392 of the replay controller).
Each row points at the occurrence it was drawn on, and the runner mutates
the line it names while its text is there. Should edits move the lines,
the runner takes the nearer occurrence, which could be the other one.
