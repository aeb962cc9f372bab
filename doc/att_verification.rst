Attention engine verification
=============================

The attention engine is verified at the top level against its own
transaction-level reference model, which computes every job bit for bit from
the Numerics section of the Attention engine interface, and again in float64
with NumPy and ml-dtypes within the bound that the same page derives. The
model and the tests were written from the interface page and the top's ports
alone. The ordering protocol was model-checked in Murphi before the
sequencer and walker RTL were final.

Testbench
---------

The testbench (``dv/att``) drives ``bmx_att_top`` through the matrix
engine's AXI memory model and register driver, which it includes from
``dv/tb`` rather than copying. The memory model stalls every channel at
random, reorders read responses across IDs, interleaves read beats and can
inject error responses. The attention bench adds these classes:

.. list-table::
   :header-rows: 1

   * - Class
     - Role
   * - ``att_job``
     - Random descriptor fields under constraints, the visible positions of
       each row, the descriptor words
   * - ``att_page_allocator``
     - Pages at random addresses, pages shared between sequences, pages that
       cross 4 KB boundaries
   * - ``att_job_builder``
     - Q, K, V, block table and append rows in memory, including values in
       the pages outside the slice
   * - ``att_ref_model``, ``att_fp32``
     - The bit-exact model: element decoding, block floating point, scores,
       EXP2 and RCP with their tables computed from their formulas, the
       softmax and value updates, output rounding, partial mode and special
       values. FP32 addition, multiplication and rounding are written from
       IEEE 754 with exact integers.
   * - ``att_scoreboard``
     - Every O and statistics byte, every completion record, the interrupt,
       and a snapshot comparison showing that no other byte outside the
       completion ring changed
   * - ``att_env``
     - Ring set-up, job submission, the cycle watchdog and the read-port
       measurement

Every test starts from random initial state (``+verilator+rand+reset+2``),
runs with the bound checkers of every unit and of the AXI master, and writes
each job to a file for ``dv/scripts/check_att_float64.py``. The float64 check
fails a test on any element outside the bound or any mismatch of NaN or
infinity in class and sign that the bound's overflow rules do not allow. It
takes σ over the positions with a finite score. The job builder draws V up to
the largest finite value of each format and V scales down to the smallest
normal FP32, so that block sums and accumulators overflow and results fall
into the subnormal range. The bound is loose (it charges every Q and K
element a whole unit of truncation), so the bit-exact scoreboard is the
check that finds small errors. The largest error seen in the regression is
0.32 of the bound. A row with a score whose truncation error reaches across
the FP32 limit (Q and K elements near the largest BF16 value beside small
ones) may overflow in one evaluation and not the other, so the script leaves
that row to the bit-exact check and counts it.

A test can also write a file ``merge_<n>.txt`` into its dump folder that
names one normalized job over a whole slice and partial jobs over pieces of
it, with the same Q rows and scales. The script merges the pieces' outputs
with their (m, l) in float64, as software would, and compares the result
with the float64 result of the whole job within its bound and with the
engine's output of the whole job within twice the bound. k is taken as the
number of blocks the row sees in both, because every piece adds one
rescaling. The pieces start at multiples of 16, so their blocks are those of
the whole job.

The model is itself checked by ``make test-att-model``: 13 hand-worked jobs
with exact expected bits (identity, equal scores, causal masks, an unseen
row, a NaN key, an infinite value, a −inf score, a score 25 below the
maximum, a maximum that rises in a late block and review case A1), 120,193
arithmetic vectors compared with NumPy and ml-dtypes (FP32 addition and
multiplication, BF16 rounding, EXP2, RCP and both tables), and 40 random jobs
per seed through the float64 check.

Tests
-----

``make test`` runs the attention regression and long lists beside the
matrix engine's, with the tests of ``dv/tests/cases/att_known.list`` reported
first without failing the target. ``make test-att-perf`` runs the target
measurements.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``att_single_fp32_r1`` to ``att_single_bf16_r16``
     - Single jobs with a BF16 cache, D = 128, P = 16, FP32 and BF16 output,
       R of 1, 8 and 16, L of 1, 15, 16 and 17
   * - ``att_long_*``
     - The same with L of about 3,000
   * - ``att_queue``
     - Jobs queued in batches through an 8-entry ring, with prefetch of a
       full queue and ring wrap
   * - ``att_pages``
     - Pages at random addresses, shared between sequences and crossing
       4 KB boundaries
   * - ``att_a1``
     - Review case A1: L = 17 and L = 33 with large values and NaNs in the
       unused positions of the last page
   * - ``att_special_tiny``
     - Infinities against nonzero elements that align to 0 and against ±0,
       with BF16, E4M3 and E5M2 caches (E4M3 has no infinity, so only Q
       carries one), both signs of the scale, normalized and partial mode.
       A row with an infinite Q element is NaN whether its scores are
       infinite or NaN, so only the infinite K elements change a result
       seen at the ports.
   * - ``att_random``, ``att_random_long``
     - Constrained-random jobs over every KV format, D, P, G, T, causal and
       partial mode, fence, and special values in Q, K and V
   * - ``att_random_fields``, ``att_random_fields_append``
     - Constrained-random jobs over every descriptor field: slices up to
       2^20 − 1 positions into a sequence, unused bases and strides left at
       random, V up to the largest finite value, V scales down to the
       smallest normal FP32, and append in the second test
   * - ``att_merge``
     - Slices of one sequence as partial jobs, merged by the float64 script
       and compared with one normalized job over the whole sequence, in four
       groups over every KV format, one of them causal with T = 4
   * - ``att_prefix_share``
     - Two sequences that share the pages of their first 128 positions, read
       by four jobs in flight together, on each KV format
   * - ``att_mixed_jobs``
     - Twelve jobs queued at once that change D, KV format, output format
       and mode from one to the next
   * - ``att_sweep``
     - Every G × T split with R up to 16 (50 jobs), with D of 64, 128 and 256
       and P of 16 to 256 in turn, so that every pair of D and P is met. Each
       slice crosses a page boundary, and Q and O rows are placed head-major
       or token-major with padding.
   * - ``att_causal_slices``
     - Causal jobs with T of 2 to 16 over slices with S > 0 that end at Lseq
       or before it, and a partial job in which the first two tokens see no
       position
   * - ``att_special_nan_inf``
     - Infinite and NaN queries, a NaN key seen only by the later tokens,
       infinite keys against negative, positive and zero queries, a −inf
       score with an infinite value, infinities of one sign and of both in
       one dimension (inside a block and across blocks), and values at the
       largest finite BF16 whose block sums overflow
   * - ``att_special_softmax``
     - Scores 20 and more below the maximum (P = 0) and 19.5 below it, equal
       scores, tokens that see no position of a block, and a maximum that
       rises in a middle block and again in the last one
   * - ``att_special_fp8``
     - E4M3 and E5M2 caches with V scales: subnormal keys and values, E4M3
       NaN in K and V, E5M2 infinities of both signs, a −inf score with an
       infinite value, and V scales of 2^-120 and the smallest normal FP32,
       which make f and O subnormal
   * - ``att_append``, ``att_random_append``
     - Append, including an append job after another and appended positions
       that the job reads
   * - ``att_position_top``, ``att_position_top_slices``
     - Jobs at the top of the position space in every KV format: an append
       job with T = 2, Lseq = 2^20 − 5 and S = 2^20 − 16, a job at
       S = 2^20 − 32 with Lseq = 2^20 − 1, and a causal T = 16 job ending at
       Lseq = 2^20 − 1
   * - ``att_malformed``
     - Every validation code (0x01 to 0x05), including review case A4, with
       no byte of memory changed, the error record, the halt and the resume
   * - ``att_registers``
     - Register map, access rules and the identifier
   * - ``att_reset_traffic``, ``att_reset_first_cycle``
     - Reset in mid-traffic, and an access on each port in the first cycle
       after reset
   * - ``att_order_*``
     - The ordering model's counterexamples and review cases A2 and A5
       (Ordering model)
   * - ``att_error_descriptor``, ``att_error_table``, ``att_error_q``,
       ``att_error_k``, ``att_error_v``, ``att_error_append_read``
     - SLVERR and then DECERR on one read of the named source (codes 0x10 to
       0x15), mid-job where the source allows it. The failing job is third of
       five. The two before it must complete with correct results, its error
       record must be the only new record, and the two behind it must write
       nothing until the resume. The memory snapshot must show no changed
       byte outside the jobs up to the failing one. The halt, the error
       interrupt, STATUS, ERROR_INFO (index and response), RING_HEAD and
       JOB_COUNT are read back. The error record must follow the last beat of
       every read and the response of every write issued before it, and no
       request may follow it for 1,500 cycles. After the resume the two jobs
       behind it and a new batch must run correctly.
   * - ``att_error_early_beat``
     - Two BF16 jobs (D = 128, P = 32, G = 2, T = 1, L = Lseq = 256) behind
       one RING_TAIL write, with reads of 20 to 250 cycles interleaved across
       IDs. Beat 0 of an 8-beat Q read, and of a 16-beat K or V run, answers
       SLVERR or DECERR, and the rest of that burst is held back 120 to 300
       cycles. No request of either job may be newly offered more than 5
       cycles after the error beat's handshake (Attention engine interface,
       Errors). The outcome is then checked as for ``att_error_q``.
   * - ``att_error_o``, ``att_error_stats``, ``att_error_append_write``
     - The same for the O, statistics and append writes (0x18 to 0x1A)
   * - ``att_error_record``
     - The same with the failing job's own good record answered with SLVERR
       and then DECERR (0xFF, fatal). The job's O must still be correct, no
       record may be written for it, JOB_COUNT must not change, and the
       later jobs must write nothing. A third round fails a Q read and then
       the error record itself, with a resume written between the halt and
       the record's response, which must be dropped.
   * - ``att_error_page``
     - Page numbers checked mid-job against 2^48 (0x16), in four rounds. A V
       page and then a K page ending exactly at 2^48 must pass and be read,
       and the next page number must fail. With a page stride of 2^32 − 32,
       page 2^16 and page 2^32 − 1, whose sums wrap a 48-bit and a 64-bit
       adder into ordinary memory, must fail too. The response field of
       ERROR_INFO is not checked, because the specification gives none for
       this code.
   * - ``att_a3``
     - Review case A3 on three KV formats, after jobs of the same shape whose
       accumulators hold NaNs and values near 2^39
   * - ``att_rollback_gate``, ``att_rollback_o_decerr``,
       ``att_rollback_read_error``, ``att_rollback_record_error``
     - The rolled-back sequence of ``att_order_rollback`` with the timing
       checked at the ports (job j + 1 starts while job j's late reads are
       out, and its append source reads and append writes follow job j's
       record response), then with DECERR on job j's first O burst, SLVERR
       on its late V read, and SLVERR on its record with a 600-cycle
       response. In each failing case the cache rows and every other byte
       outside job j's writes must stay unchanged, job j + 1 must read no
       append source until the resume, and it must complete after it.
   * - ``att_full_reads``
     - 1,200-cycle reads of a job with one read per K or V row. The ports
       must show 128 read bursts in flight (8 on each of the 16 IDs).
   * - ``att_full_k_ring``, ``att_full_v_ring``
     - The first K (or V) row of block 0 returns 4,000 cycles late. The
       walker must fill the ring (8 slots at this row size) and then issue
       nothing while only that row's ID is busy. The first read after the
       late row must be block 8 of the same ring.
   * - ``att_full_write_buffer``
     - WREADY held low from the start of a job with 512 O beats. The engine
       must issue the addresses of the bursts whose beats it holds and then
       stop for 3,000 cycles below 8 bursts in flight, with a beat offered.
   * - ``att_reset_states``
     - Reset inside a read burst, inside a write burst, with a record's
       response due, with a read address held off, and while halted, each
       with a register write and read offered into the first cycle after
       reset and a clean batch of jobs after it
   * - ``att_latency``
     - The L = 64 job against its 1,800-cycle target
   * - ``att_decode_*_perf``, ``att_batch_perf``
     - The read-port targets (``make test-att-perf``)
   * - ``att_vllm_d64_perf``
     - The read-port figure of review case A6: L = 4,096 at P = 16 with eight
       heads in every token slot, so that each K or V row is a 2-beat burst,
       D = 64, E4M3, R = 8 (``make test-att-perf``)

The read port is busy in a cycle with an R handshake. The measurement window
opens when the RING_TAIL write is accepted and closes at the first cycle
with ``irq`` high after the last completion record's write response.

The ports show which full queue was reached. Read bursts in flight are
counted from the AR and last R handshakes of each ID. A full ring shows as a
walker that stops while read IDs are free and the job still has rows to read,
because a read is issued only when its destination has room. A full write
buffer shows as AW handshakes that stop with no W beat taken and fewer than
8 bursts in flight, because a burst's address is issued only once all its
beats are inside the engine.

Each ``att_order_*``, ``att_error_*``, ``att_rollback_*`` and ``att_full_*``
test runs on one seed, and each error test fails one access per round.

Unit testbenches
----------------

The softmax unit and the value unit hold the engine's bit-exact arithmetic,
so each has a testbench of its own in ``dv/unit/att``. A bench drives its
unit's ports alone, under the handshakes of the Microarchitecture page (Unit
interfaces), and is built with the unit's bound checker. Expected values
come from the reference model. The package ``att_unit_pkg`` includes
``att_fp32`` and ``att_ref_model`` unchanged and applies their EXP2, FP32
rounding, block floating point and special-sum functions one block at a
time, in the order of the model's job loop. The benches were written from
the port lists, the unit descriptions of the Microarchitecture page and the
Numerics section of the interface page, without reading the logic of either
unit.

``make test-unit`` runs both (units ``att_softmax`` and ``att_pv`` of
``dv/scripts/run_unit.sh``, or ``dv/unit/att/run.sh softmax|pv``) on seeds 1
and 2 from random initial state, with coverage counters. Their coverage files
are named ``att_coverage.*.dat``, so ``make coverage``, which reports the
matrix engine, does not count them. Each test prints counts of the cases it
reached next to its PASS or FAIL line.

The softmax bench (``tb_att_softmax``) sends each position's scores on
``sc_*`` with random gaps, in jobs that alternate between the two contexts.
A job's ``ctx_valid`` follows the statistics of the job before it in that
context. ``p_*`` and ``st_*`` are taken under random ready. Every pass is
checked for its header, the active, first, visible and zero flags of every
lane, every p of every row that is not NaN and c of every block after a
row's first. The statistics are checked for seen and NaN of all 16 rows and
for m and l of every seen row that is not NaN.

.. list-table::
   :header-rows: 1

   * - Test
     - Scores
   * - ``exp2``
     - Distances below the row maximum at every table step of every integer
       part (interpolation points 0, 1 and 1,023), at the cut-off of 20, at
       each distance whose last rounding is an exact half and next to one,
       from maxima of ±0, ±1, 0.5, 3, −7.25 and random multiples of 2^-16
       in [−8, 8], so that every difference is exact
   * - ``equal``
     - Every visible score of a row equal, with +0 and −0 mixed
   * - ``rise``
     - A running maximum that rises in later blocks, by a table step, a tie
       distance or a jump of 20 or more (c = 0)
   * - ``underflow``
     - Spreads of 17 to 40 and far wider, and both largest finite scores, so
       that p underflows to 0
   * - ``special``
     - −inf scores, NaN and +inf scores (NaN rows), rows whose every score is
       −inf, rows that are −inf for some blocks and finite later, and rows
       that see no position of a block
   * - ``mask``
     - Prefix masks, random masks and rows that see no position of a block
       or of the job
   * - ``random``
     - All of the above mixed with scores over the whole FP32 range, under
       heavier backpressure

The value bench (``tb_att_pv``) sends ``ctx_valid``, ``vblk_*`` and
``p_*`` with random gaps and models the V ring. A V block takes a slot when
it is offered and keeps it until ``vfree_valid``, and ring data is driven
three cycles after each ``vrd_*`` request, with noise in every other cycle.
After each ``accdone_*`` transfer, taken under random ready, the bench reads
every accumulator word of every row that saw a position and compares it
with the model. The p, c and flags of a pass follow the softmax unit's rules
(p at most 1.0, 0 where hidden or −inf, first on a row's first active
block), but are otherwise drawn at random. R, D and the KV format are
random per job, and a job's last block may be short.

.. list-table::
   :header-rows: 1

   * - Test
     - Values
   * - ``formats``
     - Each format's largest finite values, smallest normals and
       subnormals, zeros of both signs, and exponents spread across the block
   * - ``special``
     - BF16 infinities and NaNs, E4M3 NaN, E5M2 infinities and NaNs, with
       a −inf score on about 15% of the visible positions, so that an
       infinite V meets both p = 0 from underflow and a −inf score
   * - ``first``
     - Up to six blocks, rows whose first visible block comes late, after
       jobs that can leave NaN and infinities in the same context's words
   * - ``correction``
     - Up to eight blocks, with c of 0, 1.0, 2^-16 to 3 · 2^-16 and random
   * - ``ties``
     - BF16 at D = 64 with R of 1 or 2, where every other block of row 0
       holds one position with p = 1.0 and a V element of one or three
       halves of the last place of the corrected accumulator, so that the
       sum is an exact tie
   * - ``random``
     - Every format with a few special values, under heavier backpressure
       and with at most two V blocks in the ring

The value bench counts every block sum and accumulation whose exact value
lies halfway between two FP32 values. On both seeds every value test met
such ties rounded to even and rounded up, and the ``ties`` test fails if it
meets none of one kind. The softmax bench counts the EXP2 results whose last
rounding meets an exact half, about a thousand per seed in ``exp2``.

Both benches passed every test on seeds 1 and 2 (14 softmax runs and 12
value runs, ``dv/scripts/run_unit.sh --unit att_softmax`` and ``--unit
att_pv``). On the shared machine each bench took about four minutes to build
with two compile jobs, and its runs took about 3 s (softmax) and 9 s
(value) in all.

The softmax bench counts the blocks in which a row that has seen only −inf
scores sees only −inf again (m = m' = −inf), where the specification gives
c = EXP2(−inf, −inf) = 0.

Coverage
--------

``make coverage`` reports the attention engine with the script, rules and
90% bar of the matrix engine (Verification, Coverage). Its line and branch
figures cover ``rtl/bmx_att_*.v`` from the runs of the attention regression
and long lists, and the modules that it shares with the matrix engine are
counted there. Its cover points are the cover statements of
``dv/checkers/bmx_att_*_checker.sv`` and the covergroup bins of ``dv/att/``.
The entries and default arms of the generated exp2 and reciprocal tables
(194 points) are left out, because each entry is a constant written by
``scripts/gen_att_tables.py`` and every index has an entry.

The figures below come from the report of the 68 runs of the regression and
long lists on the design as it stands.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - Host interface
     - 68 of 68 (100%)
     - 22 of 22 (100%)
   * - Sequencer
     - 60 of 60 (100%)
     - 41 of 41 (100%)
   * - Walker
     - 658 of 658 (100%)
     - 257 of 257 (100%)
   * - KV buffer
     - 354 of 354 (100%)
     - 173 of 173 (100%)
   * - Score unit
     - 321 of 321 (100%)
     - 104 of 104 (100%)
   * - Softmax unit
     - 285 of 285 (100%)
     - 83 of 83 (100%)
   * - Value unit
     - 254 of 254 (100%)
     - 76 of 76 (100%)
   * - Output unit
     - 410 of 415 (98.8%)
     - 234 of 241 (97.1%)
   * - Common (top level, fixed-point conversion, tables less their entries)
     - 11 of 11 (100%)
     - 4 of 4 (100%)
   * - Total
     - 2,421 of 2,426 (99.8%)
     - 994 of 1,001 (99.3%)

239 of the 249 cover points are hit. The other ten are the only cover points
waived, each by a ``cover`` row of ``dv/coverage_waivers.tsv`` that gives its
reason, and any other point that is not hit fails the target.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
   * - ``error_cg.access.k_read``
     - An error response on a K read of a cache row that an append job
       rewrites, the only K rows that the memory model names
   * - ``c_k_late`` (KV buffer)
     - A K beat committed in the last cycle of the commit bound
   * - ``c_k_forward``, ``c_v_forward`` (KV buffer)
     - A read served from the write pool of either ring, which the walker's
       announcement after the commit time rules out at the top level
   * - ``c_k_pool_three``, ``c_v_pool_three`` (KV buffer)
     - Three beats waiting in the write pool of either ring
   * - ``c_drop``, ``c_drop_open`` (output unit)
     - A queued write header, or an open burst, of a job poisoned while its
       writes are formed
   * - ``c_four_tags`` (sequencer)
     - Four tags in use
   * - ``c_two_errors`` (sequencer)
     - Two error reports in one cycle

Cover points
------------

The environment samples ``job_cg`` of ``att_job_coverage`` once for every
job that the reference model computes. The value and result classes are read
from the job's Q, K and V codes in memory and from the model's O elements.
Every top-level build of ``make test`` counts the bins, and
``dv/scripts/att_cover_points.py build/att_tb`` sums them over the runs that
``make test`` left and names every bin that was never hit.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
   * - ``format``, ``output_format``, ``mode``, ``mask``
     - Each KV format, FP32 and BF16 output, normalized and partial, without
       and with the causal mask
   * - ``append_flag``, ``fence_flag``
     - Off and on
   * - ``row_count``
     - R of 1, 2 to 7, 8, 9 to 15 and 16
   * - ``group_size``, ``token_count_point``
     - G and T of 1, 2 to 15 and 16
   * - ``head_dim``, ``page_size``
     - Each D and each P
   * - ``slice_length``
     - L of 1, 2 to 15, 16, 17, 18 to 256 and above 256
   * - ``offset_slice``, ``slice_position``
     - S of 0, 16 to 4,095, and 4,096 or more
   * - ``sequence_size``
     - Lseq up to 256, up to 4,096, below 2^19, and 2^19 or more
   * - ``v_scale_range``, ``scale_sign``
     - V scale of 1.0, of 2^-8 to 16, below 2^-8, and the smallest normal
       FP32; a positive and a negative softmax scale
   * - ``q_layout``, ``o_layout``
     - Q and O rows placed token-major (the heads of one token adjacent) or
       head-major (the tokens of one head adjacent)
   * - ``heads_in_page``, ``crossing``, ``far``, ``page_shared``
     - One and several heads per token slot, a K or V row across a 4 KB
       boundary, page numbers below 2^16 and at or above it, and a page that
       an earlier job read
   * - ``row_unseen``, ``block_without_position``, ``row_nan``
     - A row that sees no position, a row that sees no position of some
       block, and a NaN row
   * - ``q_values``
     - A NaN, an infinite and a subnormal Q element
   * - ``k_values``, ``v_values``
     - A NaN, an infinite, a subnormal and a largest finite element
   * - ``fp8_values``
     - E4M3 NaN, E5M2 infinity, and subnormals of each FP8 format, in K or V
   * - ``results``
     - A NaN, an infinite, a subnormal and a zero O element
   * - Crosses
     - KV format × output format, KV format × mode, KV format × D,
       mask × mode, D × P, mask × T, mask × S > 0, and KV format × V scale
       range

The memory model's ``error_cg`` and ``port_cg`` are counted by the same
script. After the attention regression, long and known-issues lists of
``make test`` (41 runs), every bin of ``job_cg`` (147) and of ``port_cg``
(16) was hit, and 3 of the 14 bins of ``error_cg``. The regression injects
only the SLVERR on an O write of ``att_order_a5``, so DECERR, read errors and
errors on the other writes stay unhit until the error tests are written.

Ordering model
--------------

``make model`` runs ``model/bmx_att_order.m``, a message-level model of
three jobs on one page of two 16-position blocks, over 864 combinations of
job shapes: each job reads one or two blocks and appends nothing, into block
0, into block 1 (inside or past its slice) or across the block boundary, and
the later jobs may carry the fence bit. It models the walker's single
in-order read stream, reads returning in any order, one in-order write
stream on one write ID, completion records, OKAY or SLVERR on any response,
and a version per appended position. It checks that every read returns the
value that ring order defines, that fenced reads see earlier writes, the
write gate, records in ring order after their job's writes, that nothing is
written after an earlier job's error, and freedom from deadlock (as a
liveness property). With every rule in place it explores 2,478,012 states
with no error in 82 s.

The model fixed these points, which the interface page now states: the write
gate opens on the OKAY response of the previous record, not when it is
issued; the append source reads wait for the same gate; a job's K and V reads
wait for every append that earlier jobs ask for, issued or not; and the fence
waits for the earlier records' responses.

It leaves out resume, descriptor checks, Q and block-table reads, ring slots,
buffers and the write buffer's size, and multi-beat bursts. It allows at most
three reads in flight and one error per run, every job starts at S = 0, and
one location per block stands for its appended position.

With one rule removed at a time the model finds these counterexamples. The
directed tests ``att_order_*`` run them at the top level against the engine
with every rule in place, each under the cycle watchdog with 200-cycle reads
and long write responses, and check that the rule holds.

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Counterexample
   * - Last V of job j before any read of job j + 1 (review A2)
     - Job 0 with L = Lseq = 32, then job 1 rolled back to Lseq = L = 5 with
       append at position 4. The stream K0(0) K1(0) V0(0) A(1) K0(1) V1(0)
       hangs, because A(1) waits for job 0's record, which needs V1(0).
       ``make model`` checks that this deadlock is found, and
       ``att_order_a2`` runs the sequence (with L = Lseq = 64 for job 0).
   * - Write gate
     - Jobs 0 and 1 each read one block. Both O writes are issued, job 0's O
       gets SLVERR, and job 1's O is already written. ``att_order_a5``
   * - Write gate and append source gate
     - Job 0 reads block 0 and job 1 appends into block 0. Job 1's append
       lands before job 0's K0 returns, so job 0 reads the new token.
       ``att_order_rollback`` (job 0's reads of those rows 600 cycles late)
   * - Gate opened when the record is issued
     - As above, with job 0's record write failing (fatal) after job 1's
       append is issued.
   * - Append source gate
     - Job 1's append data waits at the head of the write stream for job 0's
       record, with job 0's O behind it, and the engine hangs.
       ``att_order_rollback``
   * - Own-append hold
     - Job 0 with L = Lseq ≤ 16 appends T = 1 in block 0 and reads K0 before
       the append write's response, seeing the old value.
       ``att_order_own_append``
   * - Earlier-append hold
     - Job 0 (L = 16, Lseq = 20) appends position 19 past its slice. Job 1
       (L = 32) reads K1 while job 0's append is still in the write stream.
       ``att_order_earlier_append``
   * - Fence
     - Job 1 with the fence bit reads before job 0's O has landed.
       ``att_order_fence`` (job 1 takes job 0's O rows as its Q)

Formal proofs
-------------

``make formal`` runs the attention engine's SymbiYosys tasks beside the
matrix engine's, through ``dv/scripts/run_formal.sh`` and in the same way
(Verification, Formal proofs): each task reads one unit of the shipped RTL
into a wrapper in ``dv/formal`` (``bmx_att_*_formal.sv``), the wrapper drives
the unit's inputs freely under assumptions that state what its neighbours
promise, keeps small trackers of what has been handed over and answered, and
states each property as an immediate assertion of one expression. Only the
logic in the cone of the assertions and assumptions is kept, so data paths
drop out. A proof (``prove``, abc pdr) holds for every reachable state. A
bounded task (``bmc``, abc bmc3) covers every trace of the stated number of
cycles from reset and says nothing beyond it. Every assumption sits in the
wrapper under a comment.

Each property is also written as concurrent SVA in the unit's bound checker,
so that it runs in every attention test. The KV buffer's properties and the
sequencer's ordering properties were in the checkers already, under the names
given below. The others sit in a second checker module at the end of the
unit's checker file (``bmx_att_*_proof_checker``), bound to the same unit.

.. list-table::
   :header-rows: 1
   :widths: 22 40 10 10 9 9

   * - Task (unit)
     - Properties
     - Mode
     - Depth
     - Result
     - Time (s)
   * - ``bmx_att_kv_k``, ``bmx_att_kv_v`` (``bmx_att_kv``)
     - ``a_k_commit``, ``a_v_commit``: every beat that waits in a ring's
       write pool is in its bank within 4 cycles of its arrival
       (``BMX_ATT_KV_COMMIT``). ``a_k_pool_room``, ``a_v_pool_room``: no
       beat enters a full pool. ``a_k_bank_once``, ``a_v_bank_once``: no
       bank sees two accesses in one cycle.
     - bmc
     - 20 cycles
     - PASS
     - 333, 336
   * - ``bmx_att_seq`` (``bmx_att_seq``)
     - ``a_ctx_free``: a context goes to a job only while no other job
       owns it. ``a_walk_ctx``: the walker starts a job on its own context.
       ``a_walk_order``: walker starts in ring order, once per job.
       ``a_fence``: a fenced job starts only as the oldest job, with every
       earlier record back. ``a_write_gate``: ``write_open`` only for the
       oldest job and only with every earlier record back good.
       ``a_done_order``: good dones in ring order, after the job's
       ``odone`` and with its ``wr_pending`` low.
     - prove
     - unbounded
     - PASS
     - 392
   * - ``bmx_att_qk`` (``bmx_att_qk_issue``)
     - ``a_kfree_owed``: a K slot is freed only for a block taken and not
       yet freed, oldest first. ``a_held_bound``: at most three blocks are
       held. ``a_krd_held``: the K ring is read only at the oldest block not
       yet freed, so the request that ends the block's last pass comes with
       its ``kfree_valid`` at the latest.
     - prove
     - unbounded
     - PASS
     - 1
   * - ``bmx_att_pv`` (``bmx_att_pv``)
     - ``a_vfree_owed``, ``a_held_bound``: as for K. ``a_vrd_held``: the V
       ring is read only at blocks taken and not yet freed.
       ``a_vfree_landed``: a V slot is freed only once the data of its last
       read has come back (no read of it in the cycle of the free or the
       two before).
     - prove
     - unbounded
     - PASS
     - 13
   * - ``bmx_att_out_own`` (``bmx_att_out``)
     - ``a_acc_rd_owned``: an accumulator buffer is read only between its
       ``accdone`` and its ``ctx_free_valid``. ``a_free_owned``: only a
       buffer that was handed over is released. ``a_free_landed``: a buffer
       is released only once the data of its last read has been taken.
     - bmc
     - 20 cycles
     - PASS
     - 10
   * - ``bmx_att_out_gate`` (``bmx_att_out``)
     - ``a_write_gate``: no append, O or statistics burst header is
       accepted without ``wq_drop`` unless ``write_open`` of its tag is high.
     - bmc
     - 20 cycles
     - PASS
     - 158
   * - ``bmx_att_out_reset`` (``bmx_att_out``)
     - The properties of ``bmx_att_out_own`` from any register state at
       reset (see below)
     - bmc
     - 20 cycles
     - PASS
     - 5
   * - ``bmx_att_walk`` (``bmx_att_walk_kv``)
     - ``a_block_count``, ``a_block_rows``: each ring opens blocks 0 to
       the job's last once, each with 16 rows and the last with
       ``last_rows``. ``a_kblk_pos``, ``a_vblk_pos``: block b is announced
       with first position S + 16b. ``a_rq_block``, ``a_rq_next``,
       ``a_rq_inside``, ``a_rq_size``: each K or V request reads the next
       rows of the oldest block not yet read, of up to 16 beats and no beat
       past the block's last row. ``a_kblk_read``, ``a_vblk_read``: a block
       is announced only after all its rows have been requested.
     - bmc
     - 16 cycles
     - PASS
     - 76
   * - ``bmx_att_walk_addr`` (``bmx_att_walk_page``, ``bmx_att_walk_kv``)
     - The properties of ``bmx_att_walk`` on the same trackers, and
       ``a_page_k``, ``a_page_v``: page i reaches the stream at K or V base
       + page[i] · page stride. ``a_rq_addr``, ``a_rq_row``, ``a_rq_page``:
       each K or V request starts on a row boundary of the ring, at the
       address of row t = S + 16b + r of its block, which is the page's
       address + (t mod P) · token stride, on a page that has arrived.
       ``a_rq_whole``: without coalescing, a request is exactly one row.
     - bmc
     - 16 cycles
     - PASS
     - 143
   * - ``bmx_att_walk_order_prove`` (``bmx_att_walk``)
     - ``a_fence``: a read of a fenced job is issued only once every earlier
       job has completed. ``a_rq_taken``, ``a_rq_tag``: a read carries the
       tag of a job that the walker has taken.
     - prove
     - unbounded
     - PASS
     - 9
   * - ``bmx_att_walk_order_own`` (``bmx_att_walk``)
     - ``a_kv_after_own_append``: a block that holds an appended position of
       its own job is opened only once every append write of the job has its
       response.
     - bmc
     - 24 cycles
     - PASS
     - 104

The times are wall-clock seconds from one run of ``dv/scripts/run_formal.sh``
with two tasks at a time, on a machine shared with other work at a load
average of about 20 to 35. That run took 771 s for all 17 tasks of both
engines, and the matrix engine's 8 tasks took 206 s of it.
The walker's address and order tasks were added later and were run on their
own, in the same way as ``run_formal.sh`` runs them, with two tasks at a time
at a load average of about 13. The whole target has not been run with them.
abc pdr's time on ``bmx_att_walk_order_prove`` varies from run to run on the
same model: six of eight runs of its AIG took 4 to 7 s, one 47 s, one was
stopped after 165 s, and one inside ``make formal`` gave no result in
23 minutes. The task therefore runs three copies of the engine, and the
first result ends it.

The sizes and assumptions are these.

- The KV buffer runs one job's format and D (any of the three formats and
  three values of D, chosen freely) with no flush. Its read stream holds at
  most four requests in flight, interleaved beat by beat in any order. Each
  request asks for whole rows of one ring, 1 to 16 beats from a row
  boundary, as the walker issues them, and the AXI master keeps the two
  parts of a request split at 4 KB on one ID. Ring reads follow the score
  and value units' order: a pass runs position by position (K) or slice by
  slice (V) over the 16 positions of an opened slot, with gaps at any point,
  and a new pass starts only after the last one has ended. Each ring is a
  task of its own, with the other ring idle. The bound is not proved for
  more than four interleaved requests, and abc pdr did not converge in 15
  minutes on a task that held both rings.
- The sequencer takes any jobs and error responses. The host holds an
  offer until it is taken, answers a good done with at most one ``rec_ok``
  and aborts only on a failed record write. The output unit frees only the
  context of a job that the walker has taken and starts no write of a job
  after its ``odone``, and write errors carry their own codes.
- The score and value units take blocks on any slot that no earlier block
  still holds. The value unit's proof runs without poison, because a
  dropped V block is never freed and waits for the flush.
- The output unit's tasks take jobs of D = 64 and one or two rows, any mix
  of normalized, partial, BF16 and append jobs, and any write handshake. A
  context is given only once it is free, the value unit and the softmax
  unit hand it over once per job, the softmax unit holds its statistics
  offer unless the job is poisoned, poison holds until the flush, a write
  gate stays open until the job's ``odone``, and appended rows come only
  while a gate is open. abc pdr did not converge on either task in 15
  minutes.
- The walker's task reads ``bmx_att_walk_kv`` alone, for one job of up to
  four blocks, with pages of 16 to 64 positions, any row size and
  coalescing, no append holds, no poison, and read completions in issue
  order. It checks ring addresses and lengths, not the memory addresses of
  the rows, which the scoreboard's byte comparison covers. Its 16 cycles
  reach the first requests of a job, not a whole job, and abc pdr did not
  converge on it in 15 minutes.
- The walker's address task puts the page unit in front of
  ``bmx_att_walk_kv`` and feeds it one block table word per page, each a
  free value below 16, for up to four pages. The job is the one of
  ``bmx_att_walk``, and the skip to the slice start is the one the job unit
  computes, (S mod P) · token stride. To keep the products small the bases
  and strides are whole beats, the token stride is below 16 KB and at least
  one row, the page stride is below 32 KB, and a base has free bits only in
  5 to 23 and 44 to 47, which still reaches the carry between the two 24-bit
  halves of a row pointer. With coalescing the token stride equals the row
  length, as the job unit sets it, so the rows of one request lie back to
  back in memory, and because S and P are multiples of 16 a block
  never crosses a page. Its 16 cycles reach the first requests of a job, and
  abc pdr and k-induction were not tried on it.
- The walker's order task reads the whole ``bmx_att_walk`` for two jobs in
  tag order, from a free first tag and context, without poison or flush.
  The descriptors are checked ones at small sizes (S ≤ 32, L ≤ 32,
  Lseq ≤ 96, T ≤ 2, G ≤ 2, P of 16 or 32, any format and D), with S and
  Lseq counted from 0. The bounded own-append task also counts them from
  2^20 − 48 when the top bit of Lseq is set, so that a slice can end at the
  top of the position space. The unbounded task keeps them from 0, because
  with the top of the space in scope abc pdr did not finish within the
  1,800 s limit in one run on a loaded machine. The outputs of
  the block table unit that end a job or deliver pages (``page_reserve``,
  ``page_valid``, ``done``, ``idle``), every output of the page unit and of
  the completion unit are cut to free signals, which allows every behaviour
  of those units and more. The sequencer offers a job only after its
  context, the second job with the fence bit only once the first has
  completed, and completes a job only once the walker has left it with no
  read of it waiting and every append write of it answered. Append
  responses come only for a job that has issued a read. k-induction
  (smtbmc with yices, 24 steps) failed on every property, its induction step
  starting from an unreachable state. In a 15-minute abc pdr run that held
  all five properties, pdr proved the fence, the tags and the earlier-append
  hold (``a_kv_after_earlier_appends``, after about 7.5 minutes) but not the
  own-append hold. Run alone, the earlier-append hold was not decided in 13
  minutes, so it has no task in ``make formal`` and rests on its checker
  assertion. The own-append hold is a task of its own, bounded at 24 cycles,
  which reach the first blocks of the first job but no read of the second,
  so a bounded run of the earlier-append hold would check nothing.

The 4 KB split is made in the AXI master, not in the walker, so the
walker's tasks end at its requests. The master's read proof (``bmx_axi``,
task ``read``) does not cover the split: it takes requests of at most 64
bytes and checks completions, not burst addresses. Its bound checker asserts
in simulation that no read burst crosses a 4 KB boundary (``a_ar_page``),
but no assertion compares the bursts of a split request with the request's
bytes. The proofs also leave out the Q buffers' writes and the statistics
hand-over of the output unit, which its checker asserts (``a_free_stats``)
but which has no proof.

Task ``bmx_att_out_reset`` found that an earlier output unit, which read a
BF16 pair as two words, left the pair open across a reset and issued one
accumulator read of no job in the first cycle after reset. The unit now reads
a pair in one request from a reset state machine, and the task passes.

The concurrent twins of these properties sit in the bound checkers:
``a_k_commit``, ``a_v_commit``, ``a_k_pool_room``, ``a_v_pool_room``,
``a_k_bank_once`` and ``a_v_bank_once`` in ``bmx_att_kv_checker``;
``a_ctx_not_busy``, ``a_walk_order``, ``a_fence``, ``a_write_open`` and
``a_done_order`` in ``bmx_att_seq_checker``, with ``a_walk_ctx`` in
``bmx_att_seq_proof_checker``; and the properties of the score, value,
output and walker tasks under the same names in the
``bmx_att_*_proof_checker`` modules (the walker's block counts and first
positions excepted, because they need the job's fields). The walker's address
and order properties sit in ``bmx_att_walk_order_checker``:
``a_page_addr`` checks each page address against its table word,
``a_kv_row_addr``, ``a_kv_row_whole``, ``a_kv_rows_packed`` and
``a_kv_page_known`` check each K or V request against the page addresses
that arrived, ``a_kv_after_own_append`` checks the own-append hold, and
``a_fence_alone`` checks that a read of a fenced job is issued with no read of
another job in flight. The earlier-append hold is ``a_kv_after_earlier_appends``
in ``bmx_att_walk_checker``. The tests ``att_append`` (seed 1),
``att_order_held_read`` (1), ``att_order_fence`` (1), ``att_random_append``
(14), ``att_pages`` (8) and ``att_random`` (11) pass with them. In simulation the
value unit's checker keeps a dropped block until the flush. The tests
``att_single_bf16_r8`` (seed 5), ``att_queue`` (7), ``att_random`` (11),
``att_append`` (1), ``att_order_a5`` (1), ``att_reset_traffic`` (16) and
``att_reset_first_cycle`` (17) pass with them, and so do the other tests of
``dv/tests/cases/att_regress.list`` on their listed seeds (24 tests in all,
``BENCH=att dv/scripts/run_tests.sh``). The long list and the known-issues
list were not run with them.
