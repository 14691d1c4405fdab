Traffic manager mutants
=======================

The table ``dv/tm/mutants.tsv`` lists 30 one-line RTL faults in the
traffic manager's seven units. They are deliberate test bugs: each is
applied to a copy of the tree under ``build/mutants/``, never to the design
itself, and the test named in its row must then fail. ``make tm-mutants``
runs the rows of the units listed in ``TM_MUTANT_UNITS`` in ``tm.mk``, and
``make mutants`` runs them after the other blocks' tables.

How rows are drawn
------------------

The rows were drawn once by the bridge's script, ``scripts/mutants.py
--block tm draw``, with the same fixed operators and rules as the other
blocks (see the bridge's Mutants document), one draw per unit and kind at
seed 7, and the table was committed before any row was run. A unit's rows
join CI in the landing where its own unit test first passes. Later draws
only add rows.

.. list-table::
   :header-rows: 1
   :widths: 12 18 20 50

   * - Rows
     - Unit
     - Test
     - Kinds
   * - 1 to 5
     - ingress
     - ``tmunit-in``
     - 3 control, 2 data
   * - 6 to 10
     - admission
     - ``tmunit-adm``
     - 2 control, 3 data
   * - 11 to 14
     - cell buffer
     - ``tmunit-buf``
     - 2 control, 2 data
   * - 15 to 18
     - queue manager
     - ``tmunit-qm``
     - 2 control, 2 data
   * - 19 to 23
     - scheduler
     - ``tmunit-sch``
     - 3 control, 2 data
   * - 24 to 27
     - port output
     - ``tmunit-out``
     - 2 control, 2 data
   * - 28 to 30
     - registers
     - ``tmtop-abort`` (row 28), ``tmtop-smoke``
     - 1 control, 2 data

Results
-------

Every row has joined CI. The registers have no unit testbench, so their
rows run against top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Row
     - Result
   * - 1 to 27
     - Killed by their unit tests. Row 1 (the write bank named for a beat
       that did not ask admission) survived the ingress test at first, and
       the test now checks that the write bank is named only for a beat
       that asked. Row 14 (the bits above the side field in the side
       macro's row written as ones) survived at first and was waived,
       because no read returns those bits. The buffer test now checks the
       side macros' write pins against the side field's row layout in the
       architecture document, where bits 31:19 are written as zero, and
       that check catches it.
   * - 28 to 30
     - Killed by top-level tests. Rows 28 and 29 survived ``tmtop-smoke``
       at first: row 28 (the OVERSIZE interrupt set by another cut cause)
       is caught by ``tmtop-abort``, which its row now names, and
       ``tmtop-smoke`` now writes every per-class and per-port setting
       apart and reads them back, which catches row 29.
