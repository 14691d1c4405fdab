Mutants
=======

The table ``dv/mutants.tsv`` lists one-line RTL faults. They are
deliberate test bugs: each is applied to a copy of the tree under
``build/mutants/``, never to the design itself, and the test named in its
row must then fail. ``make mutants`` runs every row in parallel and prints
one line per mutant and a final count.

How rows are drawn
------------------

``scripts/mutants.py draw`` lists every line of the units' RTL that one of
its fixed operators can change (comparison, logic, increment and constant
faults), splits the lines into control and data by their wording, and draws
half of each with ``shuf`` from a fixed random source. The reset test and the
lines of a reset branch are not drawn, and neither are declarations and
loop headers. The table was committed before the first run, and later
draws only add rows. A row leaves the table only if it does not build or
its line is gone. When edits move a line, the runner takes the nearest
line with the same text.

A mutant counts as killed when its test fails in the simulator. A build
error or a wall-clock time-out is reported on its own and never counts as
a kill. The test's own cycle watchdog does count.

A row's file can be an include file of the block. The runner then checks
that every module which includes it still parses. To run chosen rows only,
give their numbers, for example ``scripts/mutants.py --block flink run
--ids 5 10 --jobs 2``.

Rows after the first run
------------------------

The first run of the 30 drawn rows left nine survivors. They were handled
as follows.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Outcome
   * - 7, 9, 22, 28
     - These faults are in the cell queue, whose own testbench is
       ``unit-cell_queue``, but the draw had named the cell-store
       testbench. With the queue testbench named, all four are killed.
   * - 5
     - The branch it changed was redundant: within a flit the beat stage
       sees a beat every cycle, so the flag it cleared was already clear.
       The branch was removed, the line is gone and the row left the
       table. Row 31 was drawn in its place.
   * - 35
     - Row 5 brought back with its original fault, on the line that sets
       ``live`` today. The mutant also clears ``live`` in a cycle with no
       beat into the stage while the link is up. The beat stage's own
       inputs could show this, but inside the packer the fetch stage and
       the hold deliver the beats of a flit on consecutive cycles, so
       ``live`` is never high in a cycle without a beat and the added clear
       never acts. ``unit-pack`` passes on the mutant. The equivalence
       checker gave no answer at ``pal_pack`` within its 1500 s budget,
       because the proof needs that invariant and the checker found no
       relation between the registers that holds it. The invariant itself
       is proved by k-induction in ``formal/pack/pack.sby`` (``make
       formal``), with every input of the packer free. The row still
       fails ``make mutants``, because only the checker's proof counts
       there.
   * - 10
     - Equivalent. The 8-bit silence count starts at 128, so counting up
       wraps to 0 after the same 128 cycles as counting down. The unit test
       now also times the silence (the first INIT request must come 128 to
       130 cycles after reset), which it did not before.
   * - 12
     - No unit test catches a field take pulsed at a delayed flush, but the
       top-level test ``reset_a`` does, so the row names ``top-reset_a``.
   * - 15
     - Equivalent. Each of the four lane terms adds 6 more, and 24 is 0
       modulo 8 in the 3-bit sum. Proved with
       ``eqy -f formal/mutants/m15.eqy -d build/eqy/m15`` after
       ``make mutants`` (not run in CI). On the accounting as restructured
       for timing the proof passed in about 13 minutes.
   * - 20
     - Waived. It changes the cell number offered while no bank can take a
       write (bank 7 of the transmit store or bank 3 of the receive store
       in place of bank 0). The store's contract leaves ``wr_cell``
       undefined while ``wr_ready`` is low. Inside the store the changed
       bank reaches only the registered write bank, whose decode is gated
       by a write that is then off, so no pin of the store's macros
       changes. The receive buffer registers ``wr_cell`` only on a write.
       The admission unit registers it in every cycle, and its cell queue
       drives it onto the write-data pins of the link table in the next
       cycle, with the write enable low. The ingress meets this case
       whenever no bank other than the one being read has a free cell. No
       behaviour changes, so no test can see it, but the equivalence proof
       compares macro pins and cannot pass at ``pal_adm`` or at
       ``pal_bridge``. Both proofs were tried with the runner and ended
       undecided when the checker's time budget ran out, after about 19
       minutes for ``pal_adm`` and 24 minutes for ``pal_bridge`` on two
       threads. This is the only waiver.
   * - 29
     - Its line was removed when the best-effort accounting was
       restructured for timing, so the row left the table. Row 32 was
       drawn in its place.
   * - 32
     - Equivalent. The line takes the smaller of ``over_pos`` and the
       zero-extended free count, and when the two are equal both arms give
       the same value.
   * - 24, 30
     - Their lines were removed when the admission accounting was
       restructured for timing, so both rows left the table. Rows 33 and
       34 were drawn in their place from the admission unit's data lines,
       which keeps 15 control and 15 data rows. Both are killed by
       ``unit-adm``.
   * - 36, 37, 38
     - Rows 24, 29 and 30 came back under these numbers with their
       original faults, each on the line that now does the same job. Row
       36 clips the staged gap of a class above its new minimum. Row 37
       takes the one cell of a die credit from the free pool, and since the
       rework the same line also charges a lossless one-cell grant above the
       minimum. Row 38 adds the one cell of a single-cell charge to a
       class's usage, now for every class rather than the lossless ones
       alone. All three are killed by ``unit-adm``.
