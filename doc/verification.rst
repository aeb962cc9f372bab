Verification
============

Model checking
--------------

Two Murphi models check the ownership and ordering rules of the engine. They
are run by ``make model`` outside CI with rumur, whose C output is compiled with
``-O2 -mcx16``. A run fails on any assertion, invariant, liveness or deadlock
error, on a cover statement that is never reached, or past five minutes.

The message-level model (``model/bmx_order.m``) treats every unit as one step
per message. It has three jobs of two K panels and two tiles, two halves and
one injected error (read, C write or completion record). It checks half and
slot ownership, the C gate, completion order, that no late read beat lands in
a buffer after an error, that C is written at most once per job across a halt
and resume, and that the ring always finishes. It explores 2,886 states in
under a second.

The pipeline model (``model/bmx_seq_pipe.m``) follows the sequencer cycle by
cycle. One clock rule computes every register of the next cycle from the
current one, and its parameters choose every input of that cycle: the ld, cmp,
dr, st and done ready signals, a read completion, an ld_issued, or both for one
kind, half_free, dr_done, st_done, a write response, the response to a
completion record, and the next job. It holds the job tags, records, fail and
abort registers, the half table with its load accounting, the load and compute
walkers, the slot table, and the pending and busy drain queues. Only the stalls
and bypasses of the sequencer's design are modelled.

.. list-table::
   :header-rows: 1

   * - Size
     - Value
   * - Job tags
     - 2
   * - Jobs
     - 2: a block of 2 tiles in 2 rows, then 2 blocks of 1 tile behind a
       fence
   * - K panels per block
     - 2
   * - Halves, slots
     - 2, 2
   * - Errors per run
     - 1 (read, C write or record write, the last one raising abort)

The pipeline model checks:

.. list-table::
   :header-rows: 1

   * - Group
     - Property
   * - Ownership
     - A half is never loaded, and no read data lands in it, while a compute
       command still reads it. A first panel is built only on a free slot, and
       a draining slot is never built. A half is never read before both kinds
       have landed.
   * - Data
     - Every panel is computed exactly once for every tile. Every block row is
       drained exactly once, after all of its panels. A good done follows every
       panel and every row of its job.
   * - Order
     - Dones leave in ring order. A job stores only after the record of the
       previous job has come back. A fence job starts loading only after every
       earlier record has come back. At most one good record is owed.

The pipeline model leaves out the MXFP4 scale kinds, edge tiles, jobs of more
than one block column, read bursts of more than one completion per kind, and
more than one load-side and one drain-side completion in the same cycle. Error
codes and responses are not checked. The model comment lists the details.

At this size the pipeline model explores 53,686 states in about 100 seconds
on eight cores. It checks safety only. A liveness property that every job
finishes was tried at three jobs and at two, and did not finish within five
minutes at either size, so freedom from deadlock rests on the message-level
model. Three jobs, which would let the tags wrap, ran past five minutes as
well. Copies of the model with a planted fault were stopped by the matching check
for a first panel built without a free slot and for a load started on a half
that is still being read. A copy without the C gate was not caught: at two
jobs the second job carries the fence, so it cannot load before the first
job's record is back and the gate is never tested here. The C gate is
checked by the message-level model, which catches the same fault, and by the
top-level test ``chain``.

Its first runs found three gaps in the environment
rules that the sequencer relies on: a store completes only after the drain of
its own row has been sent, a half may still be marked COMPUTING by a job that
has already finished, and spad_idle must cover compute commands that carry no
release, because the half of a poisoned job is freed by the flush without a
half_free.

Coverage
--------

Every testbench of ``make test`` is built with Verilator's line and user
coverage (``--coverage-line --coverage-user``), and every test leaves its
counts in its own folder. ``make coverage`` reruns the tests of the regression
and long lists whose counts are missing, then ``scripts/coverage_report.py``
adds up the counts of every top-level and unit testbench run and reports the
figures per unit and in total.

Only files in ``rtl/`` count. Testbench and checker code is left out of the
line and branch figures. A line counts once however many instances carry it,
and it is hit if a block or branch arm that spans it was reached by any
instance in any run. Verilator places its line points in procedural blocks
and in the arms of ``? :``, so a continuous assignment without a conditional
has no line of its own. A branch point is one arm of an ``if``, ``else``,
``case`` item or ``? :``. The bar is 90% of the lines and 90% of the branch
points of every unit and of the whole design. The target fails below it, and
it fails for a unit that has no coverage data.
The FIFO, the RAM wrappers, the K panel table and the top level are reported
together as common.

The cover points are every ``cover property`` in ``dv/checkers/`` and every
bin of the testbench's covergroups, counted from the coverage data because
``get_coverage()`` returns 0 in Verilator. A cover statement bound to several
instances is one point, hit if any instance reaches it. A point that is never
hit fails the target.

Exclusions are listed in ``dv/coverage_waivers.tsv`` as a file pattern, a
pattern of the source line and the reason, and are applied by the report step.
No logic is removed for them.

No exclusion is in force, and the waiver file holds none. The behavioural
model of the RAM wrappers needs none, and their macro branch is not compiled
for simulation.

The figures below come from the unit testbenches alone (``make test-unit``,
all 40 tests passing, on the design after the clean-up that named the port
widths), read by ``scripts/coverage_report.py``. The top-level testbench built
with coverage did not finish building in the time available, so the host, sequencer, address generator, scratchpad and epilogue
have no figures yet, and the checkers' cover points of those units are not yet
counted.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - AXI master (unit testbench)
     - 347 of 347 (100%)
     - 138 of 138 (100%)
   * - MAC array (unit testbench)
     - 126 of 126 (100%)
     - 41 of 41 (100%)
   * - Row accumulate units (unit testbench)
     - 473 of 473 (100%)
     - 173 of 173 (100%)
   * - FIFO and RAM wrappers within these testbenches
     - 26 of 26 (100%)
     - 20 of 20 (100%)

The seven cover statements that the unit testbenches carry are all hit.
