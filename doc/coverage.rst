Coverage
========

Line and branch coverage of the RTL is measured with Verilator 5.052,
because the simulator counts neither. Every unit testbench and top-level
test is built a second time under Verilator with line and user coverage
turned on, run with the same seeds, and the data of all runs is merged
with ``verilator_coverage``. A script (``cov/cov_report.py``) then reads
the merged data, keeps the files under ``rtl/``, applies the exclusion
list and prints the figures. The testbenches, checkers and macro models
are compiled and run but never counted.

Running coverage
----------------

Run the whole set from the repository root::

    make coverage

This builds every testbench in ``UNITS`` (``dv/unit/NAME/files.f``) and
the top-level testbench (``dv/top/files.f``) once, runs each unit for
every seed that ``make test`` uses and each test in ``TOP_TESTS`` with
``+test=NAME``, and fails if the total line or branch coverage is below
90%. You can measure a single testbench with ``make coverage-NAME``, where
NAME is a unit (``coverage-fifo``) or a top-level test
(``coverage-smoke``). That target prints the same report but applies no
percentage gate, only reports the test plan's cover points, and does not
check the files and exclusions that the one testbench leaves unused.

The Verilator options are ``--binary --timing --assert --coverage-line
--coverage-user`` with zlib linked for the DPI model. Toggle coverage is
off. Each run is limited to 600 seconds (``COV_TIMEOUT``). The results are
placed in ``build/cov/all`` (or ``build/cov/NAME``):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``summary.txt``
     - Per-file and total line and branch figures
   * - ``missed.txt``
     - Lines and branch arms never run, grouped by file
   * - ``annotated/``
     - RTL sources annotated by ``verilator_coverage``, where lines marked
       ``%00`` were never run
   * - ``merged.dat``, ``rtl.dat``
     - Merged data of every run, and its RTL points alone
   * - ``dat/KIND-NAME-SEED.log``
     - Output of each run

The builds are kept in ``build/cov/build`` and are rebuilt only where a
source changed.

What is measured
----------------

A point is counted once per source location, whatever the number of
instances or parameter sets that carry it, and is hit when any instance in
any run reached it.

Line coverage
  Verilator files each block of statements as a line point and lists the
  source lines it holds. A line counts as hit when a point that holds it
  was reached. Continuous assignments carry no line points, so a module
  built only from ``assign`` statements is measured through its ``?:``
  arms alone.

Branch coverage
  Every arm of an ``if``, ``case`` and ``?:`` counts as one branch.
  Verilator 5.052 files an arm that holds a block of statements as a line
  point (``o`` is ``if``, ``else``, ``elsif`` or ``case``) and an arm on a
  single line, an empty ``else`` and each side of ``?:`` as a branch point
  (``cond_then`` and ``cond_else`` for ``?:``). The script counts both
  kinds. Expression and toggle coverage are not collected.

Cover points
  Covergroup bins and ``cover property`` statements in the testbenches
  and bound checkers are listed by name with their hit counts. The cover
  points named in the "Cover points" table of the test plan are matched
  by bin name. The full run fails when one of them is never hit, except
  those whose row the plan marks "Reported only". ``get_coverage()``
  returns 0 in Verilator, so the script reads the bins from the data.

The full run fails on any of the following:

* a testbench that does not build, a run that fails or times out, or a
  run that leaves no data file,
* a line of the data or of the exclusion list that the script cannot read,
  or a file that it cannot find,
* an RTL file of ``rtl/pal_bridge.f`` that no testbench compiled, or a
  compiled RTL file with no points and no exclusion,
* an exclusion that matches nothing,
* an RTL source edited after the coverage run started,
* total line or branch coverage under 90%, or a required cover point never
  hit.

Exclusions
----------

``cov/exclusions.tsv`` holds one exclusion a line, as three tab-separated
fields: the file, the target and the reason. A target is a line number or
range, ``re:PATTERN`` (matched against the line that Verilator gives for
the point), ``function:NAME``, or ``*`` for a file with no points at all.
Keep the list short and give every entry a reason that a reviewer can
check against the source.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - File
     - Target
     - Reason
   * - ``rtl/common/pal_crc32_shift.v``
     - ``shift_mask``
     - Constant function, evaluated for a localparam at elaboration and
       never at run time
   * - ``rtl/common/pal_crc32_slice.v``
     - ``crc_mask``
     - Constant function, as above
   * - ``rtl/common/pal_ffs.v``
     - ``levels_for``
     - Constant function, as above
   * - ``rtl/rxchk/pal_rxchk.v``
     - whole file
     - Instances and wiring only, with no points
   * - ``rtl/top/pal_bridge.v``
     - whole file
     - Instances and wiring only, with no points
   * - ``rtl/lnk/pal_lnk.v``
     - ``default:`` arm of the state case
     - The state register only takes the five named codes, so the arm for
       the three unused codes cannot be reached

Latest figures
--------------

The figures below were measured with ``make coverage`` in a clean clone of
the repository at commit ``d543303``, as CI runs it. That run built the 15
unit testbenches in ``UNITS`` (``lnk`` with seeds 1, 2 and 3, the others
with seed 1) and ran the 30 top-level tests in ``TOP_TESTS`` (``random``
with seeds 1 to 4, the others with seed 1). All 50 runs passed.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - File
     - Lines
     - Branches
     - Excluded
   * - ``rtl/adm/pal_adm.v``
     - 60/63 (95.2%)
     - 29/31 (93.5%)
     - 0
   * - ``rtl/adm/pal_adm_acct.v``
     - 158/158 (100%)
     - 81/82 (98.8%)
     - 0
   * - ``rtl/coal/pal_coal.v``
     - 95/96 (99.0%)
     - 40/43 (93.0%)
     - 0
   * - ``rtl/lnk/pal_lnk.v``
     - 161/165 (97.6%)
     - 81/83 (97.6%)
     - 2
   * - The other 21 files with points
     - 1162/1162 (100%)
     - 487/487 (100%)
     - 28
   * - Total
     - 1636/1644 (99.5%)
     - 718/726 (98.9%)
     - 30

Both totals are above the 90% gate and no file is under 90%. The points
never reached are listed in ``build/cov/all/missed.txt`` after a run. In
the run above they were a best-effort beat meeting a store that is not
ready (``pal_adm.v``), a best-effort packet limit above the pool size
(``pal_adm_acct.v``), two classes becoming pending in one cycle and the
saturation of the coalescing and refresh timers (``pal_coal.v``), and a
software re-init or peer INIT while the PHY link is down (``pal_lnk.v``).

Every required cover point of the test plan was hit. ``CP_HDR_ALLOC``,
which the plan reports only, was not, because no test programs a credit
limit above the peer's receive allocation.
