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

The figures below were measured with ``make coverage`` on a copy of the
repository at commit ``141b000``. That run built the 15 unit testbenches
in ``UNITS`` (``lnk`` with seeds 1, 2 and 3, the others with seed 1) and
ran the 26 top-level tests in ``TOP_TESTS`` (``random`` with seeds 1 to 4,
the others with seed 1). 45 of the 46 runs passed. The top-level test
``failed`` stopped under Verilator with ``A LOST_CELLS 96, expected 87 to
95``, although the simulator passes it with seed 1, so its data is missing
and the run as a whole failed.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - File
     - Lines
     - Branches
     - Excluded
   * - ``rtl/adm/pal_adm.v``
     - 58/61 (95.1%)
     - 27/29 (93.1%)
     - 0
   * - ``rtl/adm/pal_adm_acct.v``
     - 138/138 (100%)
     - 75/76 (98.7%)
     - 0
   * - ``rtl/coal/pal_coal.v``
     - 95/96 (99.0%)
     - 40/43 (93.0%)
     - 0
   * - ``rtl/lnk/pal_lnk.v``
     - 157/163 (96.3%)
     - 79/82 (96.3%)
     - 2
   * - The other 21 files with points
     - 1164/1164 (100%)
     - 493/493 (100%)
     - 28
   * - Total
     - 1612/1622 (99.4%)
     - 714/723 (98.8%)
     - 30

Both totals are above the 90% gate and no file is under 90%. The points
never reached are these:

* ``pal_adm.v``: a best-effort first beat that is admitted while the
  store is not ready, and a best-effort beat in the pass state while the
  store is not ready.
* ``pal_adm_acct.v``: a best-effort packet limit above the pool size.
* ``pal_coal.v``: two classes becoming pending in the same cycle, and the
  saturation of the coalescing and refresh timers.
* ``pal_lnk.v``: a software re-init and an INIT from the peer while the
  PHY link is down, and an INIT_ACK taken while the link is quiet, which
  moves the own session tag past the echoed one.

Four required cover points (``CP_FAILED_COUNT``, ``CP_FAILED_TIMEOUT``,
``CP_FAILED_IRQ`` and ``CP_FAILED_REINIT``) were never hit, because only
the failing test ``failed`` reaches them. ``CP_HDR_ALLOC``, which the
plan reports only, was not hit either. Every other cover point of the
test plan was hit.

Limits
------

* Verilator starts every variable at zero, not at random, and draws a
  different random stream from the simulator for the same seed. A run
  under Verilator is therefore not the same stimulus as the simulator's
  run with that seed, and a test can pass in one and fail in the other.
* The figures count lines and arms, not conditions within an expression,
  so a condition that is only ever false inside a larger ``&&`` is not
  reported.
* Points are merged over parameter sets. A line reached in one instance of
  a module counts as hit for every instance.
