Mutants
=======

The table ``dv/mutants.tsv`` lists one-line RTL faults. They are
deliberate test bugs: each is applied to a copy of the tree under
``build/mutants/``, never to the design itself, and the test named in its
row must then fail. ``make mutants`` runs every row in parallel, prints one
line per mutant, and ends with the counts of the table, for example::

   mutants: bridge, 34 rows, 29 killed, 3 proved equivalent, 2 waived
   34 passed, 0 failed

The flit link and the traffic manager keep their own tables
(``doc/flink/mutants.rst`` and ``doc/tm/mutants.rst``), run by the same
script.

Verdicts
--------

Each row ends with one of these verdicts. Only the first three pass.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Verdict
     - Meaning
   * - killed
     - The named test failed while it ran: a check, an assertion or the
       testbench's own cycle watchdog reported a failure with its time and
       scope.
   * - proved
     - The test passed, the row's note begins with ``equivalent``, and the
       equivalence checker proved the mutant equal to the RTL (below).
   * - waived
     - The test passed and the row's note begins with ``waived`` and gives
       the reason. A table may waive two rows at most, counted over the
       whole table, or no waiver counts.
   * - survived
     - The test passed and nothing else applies.
   * - proof failed
     - The checker found a difference, gave no answer within its budget,
       or could not be run.
   * - does not build, no verdict, timed out
     - The mutant did not parse or compile, the test failed before the
       simulator ran, or the test ran past 900 s of wall time. None of
       these is a kill.
   * - line gone, unchanged, not in the block, not a test, known issue
     - The row cannot be run as written: its text is no longer in its
       file, it changes nothing, its file is not RTL of the block, or its
       test is not a simulator test or is a listed known issue, which fails
       on the RTL itself.

A proved row means that the checker showed the original and the mutated
RTL of the proof's top, at that top's default parameters, each equal to
one netlist synthesized from the mutant, on every output bit and every
macro input pin, for every input sequence after ``rst_n`` is held low for
two clock cycles, and for every power-up value of the registers that the
reset does not set. The top is the module of the mutated file, or the
module that a note ``equivalent at <module>:`` names. A top that the block
instantiates with its parameters set, or not at all, is refused, because
the proof would not cover the design as it is used. The recipe is
``mutant_proof`` in ``tools/mutants.mk``, and ``make mutant-proof`` runs it
on one mutated copy.

To run chosen rows only, give their numbers, for example
``scripts/mutants.py --block bridge run --ids 10 15 --jobs 2``. Each
row's test log is kept as ``mutant.log`` in its copy, cut to its first
20,000 and last 200 lines, and a proof's log as ``proof.log``. A test is
stopped 100 lines after its first failure, which already decides the
verdict.

How rows are drawn
------------------

``scripts/mutants.py draw`` lists every line of the units' RTL that one of
its fixed operators can change (comparison, logic, increment and constant
faults), splits the lines into control and data by their wording, and draws
half of each with ``shuf`` from a fixed random source. The reset test and the
lines of a reset branch are not drawn, and neither are declarations and
loop headers. The table was committed before the first run, and later
draws only add rows. When edits move a line, the runner takes the nearest
line with the same text.

A row whose line is gone stays, or comes back, as a row of its own with
the same fault on the line that now does the same job. Rows 35 to 38 were
placed that way by hand rather than drawn, because the lines that now do
their jobs (two of them wire declarations) are not all lines the draw
would take.

History of the table
--------------------

Rows 1 to 30 were drawn first. Apart from line numbers and the notes, the
rows changed as follows.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Rows
     - Change
   * - 7, 9, 22, 28
     - The faults are in the cell queue, whose own testbench is
       ``unit-cell_queue``, but the draw had named the cell-store testbench.
       The test column was corrected, and all four are killed.
   * - 12
     - No unit test catches a field take pulsed at a delayed flush, so the
       test column names the top-level test ``reset_a``, which kills it.
   * - 5
     - It survived the first run. The branch it changed was then removed
       as redundant, its line was gone and the row left the table. Row 31
       was drawn in its place, and row 35 brings it back.
   * - 24, 29, 30
     - They were killed in the first run. Their lines were removed when the
       admission accounting was restructured for timing, and the rows left
       the table. Rows 32, 33 and 34 were drawn in their place, and rows
       36, 37 and 38 bring them back.

No row's fault was rewritten, and no row was drawn again. The table now
holds 34 rows: 16 control and 18 data.

Rows that are not killed
------------------------

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Row
     - Verdict
     - Reason
   * - 10
     - proved
     - The 8-bit silence count starts at 128 and is loaded nowhere else, so
       counting up wraps to 0 after the same 128 cycles as counting down.
       Proved at ``pal_lnk``. The unit test also times the silence (the
       first INIT request must come 128 to 130 cycles after reset).
   * - 15
     - proved
     - Each of the four lane terms adds 6 more, and 24 is 0 modulo 8 in the
       3-bit sum. Proved at ``pal_adm_acct``.
   * - 32
     - proved
     - The line takes the smaller of ``over_pos`` and the zero-extended
       free count, and when the two are equal both arms give the same
       value. Proved at ``pal_adm_acct``.
   * - 20
     - waived
     - It changes the cell number offered while no bank can take a write
       (bank 7 of the transmit store or bank 3 of the receive store in
       place of bank 0). The store's contract leaves ``wr_cell`` undefined
       while ``wr_ready`` is low, and no user acts on it then, so no test
       can see it. The admission unit still registers it in every cycle,
       and its cell queue drives it onto the write-data pins of the link
       table in the next cycle, with the write enable low. The proof
       compares macro pins, so it cannot pass at ``pal_adm`` or at
       ``pal_bridge``. Both were tried and ran out of the checker's budget
       undecided, after about 19 and 24 minutes.
   * - 35
     - waived
     - Row 5 brought back on the line that sets ``live`` today. The mutant
       also clears ``live`` in a cycle with no beat into the beat stage
       while the link is up. Inside the packer the fetch stage and the hold
       deliver the beats of a flit on consecutive cycles, so ``live`` is
       never high in a cycle without a beat, the added clear never acts,
       and ``unit-pack`` passes. ``formal/pack/pack.sby`` proves that
       invariant by k-induction with every input of the packer free, and
       the assertion ``a_live_beat`` checks it in every simulation. The
       equivalence checker gave no answer at ``pal_pack`` within its
       1500 s budget, because it found no relation between the registers
       that holds the invariant.

Rows 36, 37 and 38 are killed by ``unit-adm``, and also by the top-level
test ``admission_edges``, which was written from the admission rule of the
interface specification and measured against them. Row 36 clips the
staged gap of a class above its new minimum. Row 37 takes the one cell of
a die credit from the free pool, and since the rework the same line also
charges a lossless one-cell grant above the minimum. Row 38 adds the one
cell of a single-cell charge to a class's usage, now for every class
rather than the lossless ones alone. Row 29's job is now shared by three
lines that each subtract the die credit's cell, and row 37 takes the one
that serves a die credit with no return.
