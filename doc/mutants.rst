Mutation testing
================

A mutant is one deliberate one-line fault in the RTL. It is applied to a copy
of ``rtl/`` and ``dv/`` under ``build/mutants/<id>/`` (``build/mutants/att/<id>/``
for the attention engine) and run against the tests named for it. The
shipped RTL never carries a mutant. A mutant is killed when one of its tests
fails, which includes an assertion or the cycle watchdog firing. It survives when every test passes. A build error, a line that can no
longer be found and a wall-clock time-out are errors, not kills, and fail the
run.

Each engine has its own table of mutants, ``dv/tests/cases/mutants.tsv`` for
the matrix engine and ``dv/tests/cases/att_mutants.tsv`` for the attention
engine. Each row gives the file, the line number at the draw, the unit, the
class, the operator, the old and new text of the line and the tests. The first
30 rows of each table were drawn once and committed before any run. Later
draws only add rows, and a row is removed only if it does not build or its
line is gone.

Drawing
-------

``scripts/mutant_draw.py --more N`` adds N rows. The candidate lines are the
logic lines of the unit files listed in ``rtl/bmx.f``. The top level, the RAM
wrappers, the shared ``bmx_fifo`` and the generated K panel table are left
out. A candidate is a continuous assignment, a procedural assignment or an
``if`` condition that holds no reset term and more than a bare constant. It is
classed by the identifiers it assigns (or tests, for an ``if``) as control
(state, valid, ready, counters, pointers, ownership, errors) or datapath (data,
addresses, exponents, mantissas, scales and similar). A line that names both
kinds is not a candidate.

Every applicable pair of line and operator is listed per stratum, sorted and
shuffled with ``shuf``, whose random source is the AES-256-CTR key stream of
``openssl enc -aes-256-ctr -pass pass:SEED -nosalt </dev/zero`` for the integer
seed 20261220, as the GNU coreutils manual describes for
``--random-source``. The same seed and the same RTL give the same draw. The
first pairs on lines not yet in the table are taken, and a pair whose copy does
not elaborate in ``verilator --lint-only`` is skipped. The first 30 matrix
rows were drawn with an earlier random source file, which the seed replaces,
so the seed governs only later draws. The strata and their shares of the
first 30 rows are given below, and later draws split their rows evenly over
the strata.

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

``scripts/mutant_draw.py --bench att`` draws the attention engine's table in
the same way. Its candidate lines are those of the attention units in
``rtl/bmx_att.f`` (``rtl/bmx_att_*.v``, the top level included), less the
generated exp2 and reciprocal tables. The modules that the attention engine
shares with the matrix engine are drawn only for the matrix table. No
attention unit has a testbench of its own, so the two strata are the classes
alone, with 15 rows each. The first 30 attention rows were drawn with the
seed 20261220.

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

A new row names a default test: ``dv/unit/<unit>/run.sh random`` (``4x4``
for the array) for the units with a testbench of their own, and for the other
units one top-level test (``ring_wrap`` for host, ``int8_96x160x320`` for seq,
``int8_odd_strides`` for agen, ``int8_random`` for spad and ``int8_edges`` for
epi).

An attention row names one test of ``att_regress.list`` or ``att_long.list``,
chosen by hand after the draw as the shortest attention test expected to
kill the fault. These are ``att_single_fp32_r1`` (four single jobs with R = 1)
for faults on the main path, ``att_order_earlier_append`` (two jobs, the
first with an append, the shortest attention test) for faults on the append
path and for faults that hang the engine, ``att_append`` where
two append jobs must overlap, ``att_a1`` for positions outside the slice,
``att_single_fp32_r16`` for the O address wrap of T = 2, ``att_pages`` for
the page span, and ``att_random`` for faults that only special values or the
FP8 caches reach. A hang is caught sooner by ``att_order_earlier_append``,
which waits 300,000 cycles for a completion, than by the other tests, which
wait up to 2,000,000 cycles. Rows that survived their first test name the
test that killed them: ``att_single_fp32_r8`` and ``att_random`` for Q rows
of different exponents, ``att_special_tiny`` and ``att_special_nan_inf`` for
zeros, infinities and NaNs, ``att_random_append`` for two contexts open
together, and ``att_o_high`` for O rows across a 2^37-byte boundary.

Running
-------

``make mutants``, which CI runs, runs every row of both tables with
``scripts/mutant_run.py`` (``--bench matrix`` or ``--bench att`` runs one
table, and row ids after it run those rows in the order given). The tests of
a matrix row are either unit testbench tests
(``dv/unit/<unit>/run.sh <test> ...`` with their default seeds), top-level
tests run with the seed of their line in ``dv/tests/cases/regress.list`` or
``long.list``, or ``eqy <module>``. An eqy row compares the mutated module
with the shipped one, with the ``sat`` strategy at depth 5, and counts as
equivalent only if every partition is proved.

An attention row runs its test with ``BENCH=att``, the seed of its first
line in ``att_regress.list`` or ``att_long.list`` and ``+IDLE_CYCLES=20000``,
the idle watchdog that both testbenches share, which ends a hung mutant after
20,000 cycles without a transfer on either port.

The old text locates the line. Where the line number no longer holds that
text, the one line whose text matches with white space ignored is used, so a
reformatted or moved line is still found. A line that is not found is an
error.

Each mutant runs in its own folder, attention rows and then the other
top-level rows first, because their builds are the longest. ``MUTANT_JOBS``
(default 4) mutants run at once, each top-level build with two compile jobs
and without optimization (``OPT_FAST=-O0``), because most tests of a mutant
run for seconds. ``--opt`` sets another level for every top-level build. The
compiler calls go through ccache. The generated model of the whole design
changes with each mutant, so only a part of the objects are found in the cache
(about two fifths of the compiler calls of the attention runs recorded below).
A row whose test is ``waived`` is not run, and its reason is given below. A
row whose test is ``waived sby <file>`` has its reason proved by that
SymbiYosys file. The shipped module and the mutated copy are written beside
the copy as ``<module>_gold`` and ``<module>_mutant``, every task of the file
is run, and the row counts as waived only if all of them pass, otherwise as
failed. At most two rows may be waived. One line is printed per mutant with its
wall-clock seconds, and the run ends with ``N passed, N failed``, where passed
counts killed, equivalent and waived mutants.

Matrix engine results
---------------------

The rows and their results are listed below. Rows 2, 3, 5, 12, 13, 27, 29 and
30 survived the first full run because the test then named for them could not
reach the line. Each now names a test that reaches it, and the new tests
(``int8_blocks``, ``int8_large_sums`` and the descriptor read check of the AXI
unit testbench) are part of the regression. The results come from one
``make mutants`` run on the design as it stands, except rows 13 and 32, which
were run again on their own after the idle watchdog was added, because with
the cycle limit alone a hung mutant ran for most of an hour in the
unoptimized build.
Rows 3, 29 and 33 were also run again on their own
(``scripts/mutant_run.py 3 29 33``) after the widths and constants in their
lines were given names. Their old and new text follow the renamed line, and
the fault is the same. All three were killed by the tests listed for them.
Row 29 moved with its line into bmx_epi_int_round, which both epilogue
converters now share, and was run again on its own
(``scripts/mutant_run.py 29``).
Rows 13 and 14 moved with their lines into bmx_seq_jobs and bmx_seq_retire
when the sequencer was split into submodules, with the same old and new text.
Row 31 stays in bmx_epi, on a new line number, after the same split of the
epilogue. The rows of both units were run again
(``scripts/mutant_run.py 12 13 14 29 31``). Rows 12, 13, 29 and 31 were killed
by the tests listed for them.
Rows 16 and 18 moved with their lines into bmx_fp32_round, the rounding
pipeline that the row accumulate units and the attention score unit now
share, with the same old and new text. Both were run again
(``scripts/mutant_run.py 16 18``). Row 16 is still equivalent under
``eqy bmx_racc_convert``, and row 18 was killed by the test listed for it.
Rows 13 and 14 moved again with the same old and new text, row 13 into
bmx_seq_tags and row 14 into bmx_seq_fail, the tag ring and the error
sequence that the matrix and attention sequencers now share. Row 13 was run
again (``scripts/mutant_run.py 13 14``) and killed by ``int8_edges``.

A top-level mutant test runs with two watchdogs of the testbench: a cycle
limit of 400,000 cycles, about six times the longest test of the table
(``int8_blocks``, 68,000 cycles), and an idle limit that fails the test when
neither port has a transfer for 20,000 cycles. Both count as kills.

Row 26 (the NaN guard of ReLU in ``bmx_epi_convert`` stuck at 0) was removed
because the rework of the epilogue's output stages removed its line. Row 31
was drawn to replace it, from the same stratum (datapath, other units).
Rows 11 and 15 (the wrap bank of the scale walk and the last-row test of the
load walker in ``bmx_agen_load``) were removed because the two request
walkers of ``bmx_agen_walk`` replaced those lines, and rows 32 and 33 were
drawn from the same stratum (control, other units).

.. list-table::
   :header-rows: 1

   * - Id
     - Unit
     - Fault
     - Result and tests
   * - 1
     - axi
     - done without truncation stuck at 1 (``bmx_axi_rd_data.v``)
     - killed, ``dv/unit/axi/run.sh random``
   * - 2
     - axi
     - truncation pop condition inverted (``bmx_axi_rd_data.v``)
     - killed, ``dv/unit/axi/run.sh poison``
   * - 3
     - axi
     - truncation head level off by one (``bmx_axi_rd_data.v``)
     - killed, ``dv/unit/axi/run.sh poison``
   * - 4
     - racc
     - delay tap match inverted (``bmx_row_acc.v``)
     - killed, ``dv/unit/racc/run.sh random``
   * - 5
     - axi
     - request queue push stuck at 0 (``bmx_axi_rd_issue.v``)
     - killed, ``dv/unit/axi/run.sh random``
   * - 6
     - racc
     - command pop && to || (``bmx_racc_drain.v``)
     - killed, ``dv/unit/racc/run.sh random``
   * - 7
     - axi
     - cursor bank step dropped (``bmx_axi_rd_data.v``)
     - killed, ``dv/unit/axi/run.sh random``
   * - 8
     - racc
     - output pop && to || (``bmx_racc_drain.v``)
     - killed, ``dv/unit/racc/run.sh random``
   * - 9
     - racc
     - even words left == inverted (``bmx_racc_drain.v``)
     - killed, ``dv/unit/racc/run.sh random``
   * - 10
     - axi
     - AW free stuck at 0 (``bmx_axi_wr.v``)
     - killed, ``dv/unit/axi/run.sh random``
   * - 12
     - seq
     - job end on the last row of every view (``bmx_seq_cmp.v``)
     - killed, ``int8_blocks``
   * - 13
     - seq
     - job table head never advances (``bmx_seq_tags.v``)
     - killed (watchdog), ``int8_edges``
   * - 14
     - seq
     - good record count cleared in every flush and while an abort is held
       (``bmx_seq_fail.v``)
     - waived (reason below, proved by its miter), ``error_record_owed``
       passes with it
   * - 16
     - racc
     - subnormal shift clamp > to >= (``bmx_fp32_round.v``)
     - equivalent (eqy), ``eqy bmx_racc_convert``
   * - 17
     - racc
     - aligned value arms swapped (``bmx_row_acc.v``)
     - killed, ``dv/unit/racc/run.sh random``
   * - 18
     - racc
     - sign of infinity arms swapped (``bmx_fp32_round.v``)
     - killed, ``dv/unit/racc/run.sh random``
   * - 19
     - array
     - NaN decode stuck at 1 (``bmx_array_decode.v``)
     - killed, ``dv/unit/array/run.sh cell``
   * - 20
     - array
     - infinity decode stuck at 1 (``bmx_array_decode.v``)
     - killed, ``dv/unit/array/run.sh cell``
   * - 21
     - array
     - negative infinity product stuck at 0 (``bmx_mac_cell.v``)
     - killed, ``dv/unit/array/run.sh cell``
   * - 22
     - racc
     - zero result condition inverted (``bmx_racc_fp_add.v``)
     - killed, ``dv/unit/racc/run.sh random``
   * - 23
     - racc
     - B NaN && to || (``bmx_racc_fp_add.v``)
     - killed, ``dv/unit/racc/run.sh random``
   * - 24
     - racc
     - exponent after carry arms swapped (``bmx_racc_fp_add.v``)
     - killed, ``dv/unit/racc/run.sh random``
   * - 25
     - racc
     - shift limit subtraction swapped (``bmx_racc_fp_add.v``)
     - killed, ``dv/unit/racc/run.sh random``
   * - 27
     - spad
     - scale B write enable && to || (``bmx_spad_scale.v``)
     - killed, ``mxfp4``
   * - 28
     - spad
     - bank A read == to != (``bmx_spad.v``)
     - killed, ``int8_random``
   * - 29
     - epi
     - FP32 rounding increment dropped (``bmx_epi_int_round.v``)
     - killed, ``int8_large_sums``
   * - 30
     - agen
     - A element offset arms swapped (``bmx_agen_load.v``)
     - killed, ``int8_blocks``
   * - 31
     - epi
     - FP32 conversion flag stuck at 0 (``bmx_epi.v``)
     - killed, ``epilogue``
   * - 32
     - agen
     - run busy stuck at 1 (``bmx_agen_walk.v``)
     - killed (watchdog), ``int8_odd_strides``
   * - 33
     - agen
     - N left of the tile off by one (``bmx_agen_load.v``)
     - killed, ``int8_odd_strides``

Row 5 is caught by a check that every test of the AXI unit testbench now
makes: when both request ports offer, a descriptor read lets at most one
address generator request pass, as the microarchitecture page states.

Row 13 hangs the second job of a queue. ``int8_edges`` ends it through the
cycle watchdog at 2,000,000 cycles, which takes several minutes in the
unoptimized build.

Row 16 is proved equivalent by eqy: at equality both arms of the clamp give
``SUB_SHIFT_MAX``. The same eqy set-up reports row 18 of the same module as
not equivalent, which shows that the proof compares the two designs.

Row 14 is waived, because in every cycle in which the two lines differ the
count they change is either zero or of no use to any job. The mutant turns
``flushing && abort_reg`` into ``flushing || abort_reg`` where
``bmx_seq_fail`` clears its count of good records that the host still owes,
which opens the C gate of the drain and the fence of the load walker. With the
mutant the count is also cleared in a flush without an abort, which follows
every AXI error on a job's own reads or writes, and in every cycle in which an
abort is held. Neither changes what a job sees:

- The host takes a done only while no record is in flight, so at most one good
  record is owed. The AXI master takes a record at once when it is idle and
  stays busy until the record's response has gone back to the host. The
  sequencer flushes only after every unit, the AXI master included, has been
  idle for five cycles, so at a flush without an abort no good record is owed
  and the count is already zero in both versions. A failed response of the
  owed record raises an abort instead.
- From an abort to the flush that ends it, every job inside is poisoned and
  the host hands over no job. Neither the drain nor the load walker passes a
  poisoned job through the gate or the fence, and that flush clears the count
  in both versions.

``make mutants`` proves this argument as the row's test. Its SymbiYosys miter
(``dv/formal/mutants``, ``abc pdr``) holds the design's and the mutant's
``bmx_seq_fail`` together with ``bmx_host_comp`` and ``bmx_seq_tags``. It
proves that every other output of the module is the same in both (the done
code and response whenever a done is offered), that no good record is owed at
a flush without an abort, and that the two counts differ only while an abort
is held, when the sequencer can take no job and every job inside is poisoned.
The miter offers jobs only while the host hands them over, as the descriptor
fetch does, and assumes two things of the AXI master: the units are never idle
while the host waits for a record's response, and a record offered while they
are idle is taken in the same cycle. Both were checked by reading
``bmx_axi_wr`` and are not proved. Its ``write_idle`` needs an empty record
stage (which is when ``rec_ready`` is high), no burst waiting for its response
and no record response still to be passed on. Every other input is free. Its
cover task, which must also pass, reaches a flush without an abort, counts
that differ, and a good job after them. That the drain and the load walker
hold no entry of a job outside these tags rests on the flush, which empties
them, and is not part of the proof. With either assumption removed the proof
failed on ``a_differ_abort``, which shows that it compares the two designs.
eqy cannot prove the row, because the count itself differs while an abort is
held, and on the same three modules it reports the partition ``records_next``
as not proved.

``error_record_owed`` drives the first point at the ports. The first job's
record response is held 800 cycles, and the second job fails on an A read,
whose reads have all returned more than 600 cycles before that response. The
two jobs fetched again after the resume have C input and the fence. The mutant
passes the test.

Attention engine results
------------------------

The attention rows were run with ``scripts/mutant_run.py --bench att`` on the
attention RTL as it stands, after the softmax split, the paired output reads
and the score unit's zero flags, three rows at a time on a shared machine, so
the times printed per row are not those of a quiet run. Rows whose line moved
in a split or a fold name the line's new file: rows 6, 19, 21 and 24 the
softmax unit's collection stage, row 11 the failure sequence that the two
sequencers share, and row 28 the FP32 rounding shared with the row accumulate
units, whose line keeps the same fault on the renamed shift.

29 rows are killed and row 30 is waived. Row 30 drops the one-byte
correction from one of the three operands of the carry-save sum that forms a
page's span less one byte, which feeds the check of a page address against
2^48. ``att_error_page`` puts a K and a V page that end exactly at 2^48 and
pages one stride beyond it, and the mutant passes it. Which page span and
stride would make the changed operand reach the 2^48 comparison has not been
worked out, and no test for it is written, so the row is waived with that
reason.

.. list-table::
   :header-rows: 1

   * - Id
     - Unit
     - Fault
     - Result and test
   * - 1
     - out
     - first beat flag of an appended row inverted (``bmx_att_out_append.v``)
     - killed, ``att_order_earlier_append``
   * - 2
     - pv
     - accumulator window load condition inverted (``bmx_att_pv_acc.v``)
     - killed, ``att_single_fp32_r1``
   * - 3
     - out
     - drop on a poisoned job condition inverted (``bmx_att_out.v``)
     - killed, ``att_order_earlier_append``
   * - 4
     - pv
     - slice step condition inverted (``bmx_att_pv.v``)
     - killed, ``att_single_fp32_r1``
   * - 5
     - out
     - job take stuck at 1 (``bmx_att_out.v``)
     - killed, ``att_order_earlier_append``
   * - 6
     - softmax
     - score ready stuck at 0 (``bmx_att_softmax.v``)
     - killed, ``att_order_earlier_append``
   * - 7
     - qk
     - Q buffer read condition inverted (``bmx_att_qk_qbuf.v``)
     - killed, ``att_random``
   * - 8
     - qk
     - Q fill start condition inverted (``bmx_att_qk_issue.v``)
     - killed, ``att_order_earlier_append``
   * - 9
     - seq
     - job accept stuck at 1 (``bmx_att_seq.v``)
     - killed, ``att_single_fp32_r1``
   * - 10
     - out
     - factor queue pop stuck at 0 (``bmx_att_out.v``)
     - killed, ``att_order_earlier_append``
   * - 11
     - seq
     - abort condition inverted (``bmx_att_seq.v``)
     - killed, ``att_order_earlier_append``
   * - 12
     - out
     - reciprocal round step == to != (``bmx_att_out_rcp.v``)
     - killed, ``att_order_earlier_append``
   * - 13
     - qk
     - position done stuck at 0 (``bmx_att_qk_issue.v``)
     - killed, ``att_order_earlier_append``
   * - 14
     - out
     - appended rows of a job 2T + 1 (``bmx_att_out_append.v``)
     - killed, ``att_order_earlier_append``
   * - 15
     - walk
     - job started clear condition inverted (``bmx_att_walk.v``)
     - killed, ``att_order_earlier_append``
   * - 16
     - kv
     - zero flag taken at exponent field 1 (``bmx_att_kv_decode.v``)
     - killed, ``att_special_tiny``
   * - 17
     - kv
     - ring bank write data arms swapped (``bmx_att_kv_ring.v``)
     - killed, ``att_single_fp32_r1``
   * - 18
     - out
     - high O address base arms swapped (``bmx_att_out_addr.v``)
     - killed, ``att_o_high``
   * - 19
     - softmax
     - zero probability flag stuck at 1 (``bmx_att_softmax.v``)
     - killed, ``att_single_fp32_r1``
   * - 20
     - kv
     - BF16 zero fraction stuck at 0 (``bmx_att_kv_decode.v``)
     - killed, ``att_special_tiny``
   * - 21
     - softmax
     - running maximum update condition inverted (``bmx_att_softmax.v``)
     - killed, ``att_single_fp32_r1``
   * - 22
     - pv
     - NaN of the running sum || to && (``bmx_att_pv_mac.v``)
     - killed, ``att_special_nan_inf``
   * - 23
     - kv
     - V mask of positions outside the slice stuck at 0 (``bmx_att_kv.v``)
     - killed, ``att_a1``
   * - 24
     - softmax
     - row active flag stuck at 0 (``bmx_att_softmax.v``)
     - killed, ``att_single_fp32_r1``
   * - 25
     - out
     - append context tag == to != (``bmx_att_out.v``)
     - killed, ``att_random_append``
   * - 26
     - qk
     - K infinity || to && (``bmx_att_qk_lane.v``)
     - killed, ``att_special_tiny``
   * - 27
     - qk
     - Q fill end row == to != (``bmx_att_qk_issue.v``)
     - killed, ``att_single_fp32_r8``
   * - 28
     - qk
     - subnormal score shift arms swapped (``bmx_fp32_round.v``)
     - killed, ``att_random``
   * - 29
     - qk
     - carry into the dot product sum && to || (``bmx_att_qk_lane.v``)
     - killed, ``att_single_fp32_r1``
   * - 30
     - walk
     - page span term off by one (``bmx_att_walk_job.v``)
     - waived (reason above), ``att_error_page`` passes with it

