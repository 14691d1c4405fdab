Coverage
========

Line and branch coverage of the RTL is measured with Verilator 5.052,
because the simulator counts neither. Every unit testbench and top-level
test is built a second time under Verilator with line and user coverage
turned on, and run with the same seeds. ``verilator_coverage`` merges the
data of all runs and writes the line points and the branch points of the
merged data as lcov data, lcov keeps the files under ``rtl/`` and prints
its summary of each, and the gate compares the two figures with 90%. The
testbenches, checkers and macro models are compiled and run but never
counted.

Running coverage
----------------

Run the whole set from the repository root::

    make coverage

This builds every testbench in ``UNITS`` (``dv/unit/NAME/files.f``) and
the top-level testbench (``dv/top/files.f``) once, runs each unit for
every seed that ``make test`` uses and each test in ``TOP_TESTS`` with
``+test=NAME``, and fails if the line or the branch coverage of the RTL is
below 90% or a cover point of the test plan was never hit. You can measure
a single testbench with ``make coverage-NAME``, where NAME is a unit
(``coverage-fifo``) or a top-level test (``coverage-smoke``). That target
prints the same figures but applies no percentage gate and does not look
at the cover points.

Each build and each run is a job of the make pool that the other
verification goals share (see "Running the whole set" in the test plan).
A run waits only for the build of its own testbench, and the C++ compile
of a build takes its jobs from the same pool. The two top-level builds
start ahead of the other jobs because each of them, with its longest
run, is the longest chain of the whole set. Every ``make coverage`` calls
Verilator again, which skips a build whose sources did not change.

The Verilator options are ``--binary --timing --assert --coverage-line
--coverage-user`` with zlib linked for the DPI model, and
``cov/exclusions.vlt`` is read before the sources. Toggle coverage is off.
Each run is limited to 600 seconds (``COV_TIMEOUT``). lcov comes from
Debian's package ``lcov``, which ``.ci/run`` installs. Each run leaves
its data, its output and a one-line verdict in ``build/cov/runs``, named
as in ``make test`` (``top-random-3.dat``). The report of a set is placed
in ``build/cov/all`` (or ``build/cov/NAME``):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``line.txt``, ``branch.txt``
     - lcov's summaries of the line points and of the branch points
   * - ``line.info``, ``branch.info``
     - The lcov data of ``rtl/`` behind them, which ``lcov --list`` breaks
       down by file
   * - ``annotated/``
     - Sources annotated by ``verilator_coverage``, where lines marked
       ``%00`` were never run
   * - ``merged.dat``, ``cover.dat``
     - Merged data of every run, and its covergroup bins alone
   * - ``dat/KIND-NAME-SEED.dat``
     - Links to the data of the set's passing runs in ``build/cov/runs``

The builds are kept in ``build/cov/build``, in the folder of each
testbench's file list (``build/cov/build/dv/top``).

What is measured
----------------

Line coverage
  The lines figure that lcov prints for the line points of ``rtl/``
  (``verilator_coverage --filter-type line``). Verilator files each block
  of statements as a line point, with the source lines it holds, and an
  arm of an ``if`` or ``case`` that holds a block counts here.
  Continuous assignments carry no line points.

Branch coverage
  The branches figure that lcov prints for the branch points of ``rtl/``
  (``--filter-type branch``): each side of every ``?:``, and each arm of an
  ``if`` or ``case`` that is a single statement or empty. Expression and
  toggle coverage are not collected.

A point is counted once for each parameter set of its module, as
Verilator writes it, and is hit when any instance in any run reached it.
A file that holds only instances and wiring (``pal_bridge.v``,
``pal_rxchk.v``) has no points and does not appear in the figures.

Cover points
  The cover points are the names in the "Cover points" table of the test
  plan, except the rows that the plan marks "Reported only". Each is
  found in the merged data as a covergroup bin of that name, wherever its
  covergroup sits in the testbench, and must have been hit at least once.
  Each test of the top-level testbench still prints the points it reached
  and fails when it misses one of its own.

The full run fails on any of the following:

* a testbench that does not build, a run that fails or times out, or a
  run that leaves no data file,
* no data to merge, or a step of ``verilator_coverage`` or lcov that fails,
* a summary without a lines or branches figure in lcov's form,
* line or branch coverage under 90%,
* a cover point of the plan that was never hit.

Exclusions
----------

``cov/exclusions.vlt`` turns coverage off for the lines below with
``coverage_off -file FILE -lines N-M``, each with its reason in a comment
above it. The lines are named by number, so when you edit a file above an
exclusion you must move the exclusion with it. Nothing checks this, and a
stale exclusion hides other lines. Keep the list short and give every
entry a reason that a reviewer can check against the source.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - File
     - Lines
     - Reason
   * - ``rtl/common/pal_crc32_shift.v``
     - 16 to 28
     - The constant function ``shift_mask``, evaluated for a localparam
       at elaboration and never at run time
   * - ``rtl/common/pal_crc32_slice.v``
     - 18 to 30
     - The constant function ``crc_mask``, as above
   * - ``rtl/common/pal_ffs.v``
     - 13 to 24
     - The constant function ``levels_for``, as above
   * - ``rtl/lnk/pal_lnk.v``
     - 325
     - The ``default:`` arm of the link state case. The state register
       only takes the five named codes, so the arm for the three unused
       codes cannot be reached

Latest figures
--------------

The figures below were measured with ``make coverage`` on the RTL in this
tree, in a clean clone. That run built the 15 unit testbenches in
``UNITS`` (``lnk`` with seeds 1, 2 and 3, the others with seed 1) and ran
the 44 top-level tests in ``TOP_TESTS`` (``random`` with seeds 1 to 8, the
others with seed 1). All 68 runs passed.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines of the line points
     - Branches of the branch points
   * - ``rtl/adm/pal_adm.v``
     - 42/44
     - 78/80
   * - ``rtl/adm/pal_adm_acct.v``
     - 47/47
     - 323/326
   * - ``rtl/coal/pal_coal.v``
     - 48/48
     - 217/224
   * - ``rtl/common/pal_ram_1r1w.v``
     - 13/13
     - 76/92
   * - ``rtl/common/pal_ram_sp.v``
     - 5/5
     - 18/28
   * - ``rtl/lnk/pal_lnk.v``
     - 51/51
     - 292/306
   * - ``rtl/rpl/pal_rpl.v``
     - 15/15
     - 225/226
   * - ``rtl/rxbuf/pal_rxbuf_egress.v``
     - 75/85
     - 106/118
   * - ``rtl/store/pal_cell_queue.v``
     - 39/39
     - 122/125
   * - The other 14 files with points
     - 530/530
     - 1,264/1,264
   * - Total
     - 865/877 (98.6%)
     - 2,721/2,789 (97.6%)

Both totals are above the 90% gate. The branch figure of the two RAM
wrappers is low because each parameter set counts on its own, and the row
and lane selection arms of a parameter set that maps to a single row are
never taken. The points never reached are marked ``%00`` in
``build/cov/all/annotated`` after a run. The largest group is the request
back-up of the egress (``pal_rxbuf_egress.v``), a register that holds a
store read request the store did not take in its cycle, which no run
filled.

Every cover point that the test plan requires was hit.

Flit link
---------

The flit link has its own run, gate and report, and counts only the
sources under ``rtl/flink/``. The bridge's figures above still count
``rtl/`` as before, and its runs never build the flit link. Run it from the
repository root::

    make flink-coverage

This builds every unit testbench in ``FL_TESTS``
(``dv/flink/unit/NAME/files.f``) and the top-level testbench
(``dv/flink/top/files.f``) under Verilator with the options above, runs
each unit test and each test in ``FL_TOP_TESTS`` (with ``+test=NAME``) on
its seeds from ``flink.mk``, and fails if the line or the branch coverage
of ``rtl/flink/`` is below 90% or a cover point in the "Cover points"
table of the flit link test plan was never hit. ``make coverage`` runs
``make flink-coverage`` first. You can measure one flit link testbench
with ``make flink-coverage-NAME``, where NAME is a unit test
(``flink-coverage-rx``) or a top-level test (``flink-coverage-holes3``),
without the gate. The results are placed in ``build/cov/flink`` (or
``build/cov/flink-NAME``), laid out as for the bridge, and the shared
blocks of ``rtl/common`` appear in the data but not in the figures.

The options that only the simulator takes (the random start state of
``enc_loop``, ``rx``, ``rx_small`` and ``fl_random_init``) are not given
to Verilator, so those runs start from zero.

The flit link adds the exclusions below. All are in ``cov/exclusions.vlt``
except the one in ``pal_fl_gf.vh``, which is marked in the file itself:

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - File
     - Lines
     - Reason
   * - ``rtl/flink/tx/pal_fl_par_slice.v``
     - 25 to 96
     - The constant functions ``x_pow``, ``coef_of``, ``data_mask`` and
       ``par_mask``, evaluated for the localparam masks at elaboration and
       never at run time
   * - ``rtl/flink/enc/pal_fl_enc_tail.v``
     - 28 to 45
     - The constant function ``rem_coef``, as above
   * - ``rtl/flink/include/pal_fl_gf.vh``
     - 23 to 31
     - The constant function ``gf_pow``, as above, used by the decoder's
       frame and locator modules. It is excluded by a ``coverage_off``
       comment in the file, because Verilator applies an exclusion of
       ``cov/exclusions.vlt`` to the first inclusion of a file only. The
       multiply ``gf_mul`` in the same file runs in the encoder tail and
       the decoder and is counted.
   * - ``rtl/flink/lnk/pal_fl_lnk.v``
     - 405
     - The ``default:`` arm of the link state case. The state register
       only takes the five named codes, so the arm for the three unused
       codes cannot be reached

The figures below were measured with ``make flink-coverage`` in a clean
clone, on the RTL in this tree. It built the 9 unit testbenches and the
top-level testbench and made 87 runs, all of which passed, with
``uncorrectable`` on seeds 1 to 8, ``retrain_at_bind`` on seeds 1 to 3
and ``random`` on seeds 1 to 4. Under
Verilator the top-level tests that randomize the
most take longest (``goodput``, ``correctable`` and ``uncorrectable``, up
to about 3 minutes each). Two tests once failed only under Verilator,
because it draws the frame's ``dist`` before the inline constraints of
``bad_frame`` and then reports the draw as failed, so the frame mix is
turned off in ``bad_frame``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines of the line points
     - Branches of the branch points
   * - ``rtl/flink/enc/pal_fl_enc.v``
     - 47/47
     - 228/234
   * - ``rtl/flink/include/pal_fl_gf.vh``
     - 8/8
     - 18/24
   * - ``rtl/flink/lnk/pal_fl_lnk.v``
     - 53/53
     - 270/276
   * - ``rtl/flink/rpl/pal_fl_rpl.v``
     - 74/74
     - 322/357
   * - The other 13 files with points
     - 324/324
     - 1,156/1,156
   * - Total of ``rtl/flink/``
     - 506/506 (100.0%)
     - 1,994/2,047 (97.4%)

Both totals are above the 90% gate.

Every cover point that the flit link test plan requires was hit.
