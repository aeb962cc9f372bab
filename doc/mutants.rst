Mutation testing
================

A mutant is one deliberate one-line fault in the RTL. It is applied to a copy
of ``rtl/`` and ``dv/`` under ``build/mutants/<id>/`` and run against the one
test named for it. The shipped RTL never carries a mutant. A mutant is killed
when its test fails, which includes an assertion or the cycle watchdog firing.
It survives when the test passes. A build error, a line that can no longer be
found and a wall-clock time-out are errors, not kills, and fail the run.

The table of mutants is ``dv/tests/cases/mutants.tsv``. It is written once by
``scripts/mutants.py draw`` and committed before any run. Later draws
(``draw --more N``) only add rows, and a row is removed only if it does not
build or its line is gone.

Drawing
-------

The candidate lines are the logic lines of the unit files listed in
``rtl/bmx.f``. The top level, the RAM wrappers, the shared ``bmx_fifo`` and
the generated K panel table are left out. A candidate is a continuous
assignment, a procedural assignment or an ``if`` condition that holds no reset
term and more than a bare constant. It is classed by the identifiers it
assigns (or tests, for an ``if``) as control (state, valid, ready, counters,
pointers, ownership, errors) or datapath (data, addresses, exponents,
mantissas, scales and similar). A line that names both kinds is not a
candidate.

Every applicable pair of line and operator is listed per stratum and shuffled
once with ``shuf --random-source=scripts/mutants.seed``, so the draw is
reproducible. The first pairs on distinct lines are taken. A pair whose copy
does not elaborate in ``verilator --lint-only`` is skipped at draw time. The
strata and their shares of the first 30 rows are given below. Units that have
their own testbench take two thirds of each class because a top-level build
takes about six minutes and 1.2 GB.

.. list-table::
   :header-rows: 1

   * - Class
     - Units with a unit testbench (axi, racc, array)
     - Other units (host, seq, agen, spad, epi)
   * - Control
     - 10
     - 5
   * - Datapath
     - 10
     - 5

The operators, in their fixed order, are listed below.

.. list-table::
   :header-rows: 1

   * - Operator
     - Fault
   * - ``invert-condition``
     - ``if (c)`` becomes ``if (!(c))``
   * - ``swap-and-or``
     - the first ``&&`` becomes ``||``, or the reverse
   * - ``eq-ne``
     - the first ``==`` becomes ``!=``, or the reverse
   * - ``relational-off-by-one``
     - the first ``<`` becomes ``<=`` (likewise ``>``, ``<=``, ``>=``)
   * - ``constant-off-by-one``
     - the first sized literal outside a select or padding moves by one
   * - ``drop-term``
     - the first ``+ x`` or ``- x`` term is removed
   * - ``stuck-at-0``, ``stuck-at-1``
     - a one-line boolean assignment is forced to a constant bit
   * - ``swap-operands``
     - the arms of a final ``? :`` are exchanged, or the operands of a
       subtraction

Each row names its test. The axi, racc and array units use their own
testbench (``dv/unit/<unit>/run.sh <test>`` with its default seeds). The other
units use one top-level test from ``dv/tests/cases/regress.list`` with the
seed given there: ``ring_wrap`` for host, ``malformed`` for the descriptor
checker, ``int8_96x160x320`` for seq, ``int8_odd_strides`` for agen,
``int8_random`` for spad and ``int8_edges`` for epi.

Running
-------

``make mutants``, which CI runs, takes the rows of the units whose own tests
kill their whole share: the MAC array (rows 19 to 21) and the row accumulate
units (rows 4, 6, 8, 9, 17, 18 and 22 to 25). Row 16 of the row accumulate
units is waived as equivalent (see Results); it has not yet been proved with
eqy. The other units' rows join CI once their survivors are killed.
``make mutants-all`` runs every row. Each mutant runs
in its own folder, and top-level mutants start first because their builds are
the longest. One line is printed per mutant and the run ends with
``N passed, N failed``, where passed counts killed mutants.
``scripts/mutants.py baseline`` runs every named test once on an unmodified
copy, because a test that fails on the shipped RTL kills nothing.

Top-level mutants are built with ``OPT_FAST=-O0`` (passed to make through
``MAKEFLAGS``), because their tests run for seconds and an unoptimized build
takes about four minutes instead of six. A top-level build peaks at about
1.2 GB. On an idle 8-core machine with ``-j 4`` the ten top-level mutants take
about 12 minutes and the twenty unit mutants about 8, so a full run takes
about 20 minutes. On a machine shared with other builds, ``-j 2`` keeps the
memory peak near 2.5 GB.

Results
-------

The first full run killed 19 of the 30 mutants, with no build errors. The
named tests all pass on the unmodified RTL (``baseline``). The survivors are
listed below.

.. list-table::
   :header-rows: 1

   * - Id
     - Fault
     - Finding
   * - 2, 3
     - truncation tracking in ``bmx_axi_rd_data``
     - Not equivalent. Killed by the axi ``poison``, ``reset`` and ``records``
       tests together, but not by ``random``, the test named in the table.
   * - 5
     - ``queue_push`` stuck at 0 in ``bmx_axi_rd_issue``
     - Not equivalent. Only the round-robin priority between run-queue and
       descriptor reads is lost, so descriptor reads can starve. Needs a
       bounded-wait property on the descriptor read port.
   * - 12
     - ``row_job_end`` set on the last row of every view in ``bmx_seq_cmp``
     - Also survives ``int8_random``, ``ring_wrap``, ``malformed`` and
       ``int8_64``. Possibly equivalent, to be proved with eqy.
   * - 13
     - job table head never advances in ``bmx_seq``
     - Not equivalent. The second job would never retire. The named test runs
       one job, so a multi-job test must be named.
   * - 14
     - abort flush taken without an abort in ``bmx_seq``
     - Not equivalent. The named test has no error, so an AXI error test
       must be named once it is in the regression list.
   * - 16
     - ``>`` to ``>=`` on the subnormal shift clamp in ``bmx_racc_convert``
     - Equivalent. At equality both arms give ``SUB_SHIFT_MAX``.
   * - 26, 29
     - ReLU of a NaN C input, BF16 and FP8 rounding in ``bmx_epi_convert``
     - Not equivalent. The named test has INT32 output, so the epilogue
       format test must be named once it passes.
   * - 27
     - scale B write enable in ``bmx_spad_scale``
     - Not equivalent. INT8 jobs have no MX scales, so an MXFP4 test must be
       named once it passes.
   * - 30
     - A element offset in ``bmx_agen_load``
     - Not equivalent. The two offsets differ only in a job with several K
       panels and M blocks, so a test of that shape must be named.
