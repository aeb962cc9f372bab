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
infinity in class and sign. It takes σ over the positions with a finite
score, and the job builder keeps V below 2^40 and the V scale at 2^-8 or more,
because the bound has no term for an overflowing accumulator or for
subnormal results. The bound is loose (it charges every Q and K element a
whole unit of truncation), so the bit-exact scoreboard is the check that
finds small errors. The largest error seen in the regression is 0.43 of the
bound.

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
   * - ``att_random``, ``att_random_long``
     - Constrained-random jobs over every KV format, D, P, G, T, causal and
       partial mode, fence, and special values in Q, K and V
   * - ``att_append``, ``att_random_append``
     - Append, including an append job after another and appended positions
       that the job reads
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
   * - ``att_latency``
     - The L = 64 job against its 1,800-cycle target
   * - ``att_decode_*_perf``, ``att_batch_perf``
     - The read-port targets (``make test-att-perf``)

The read port is busy in a cycle with an R handshake. The measurement window
opens when the RING_TAIL write is accepted and closes at the first cycle
with ``irq`` high after the last completion record's write response.

Not yet verified at the top level: AXI error responses on every read source
and write other than the O write of ``att_order_a5`` (codes 0x10 to 0x1A), a
page address past 2^48 (0x16), review case A3, and line, branch and cover
point coverage of the attention RTL. Each ``att_order_*`` test runs on one
seed.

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
     - FAIL (known)
     - 11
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

The times are wall-clock seconds from one run of ``dv/scripts/run_formal.sh``
with two tasks at a time, on a machine shared with other work at a load
average of about 20 to 35. That run took 771 s for all 17 tasks of both
engines, and the matrix engine's 8 tasks took 206 s of it.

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

The proofs do not cover the memory side of the walker (page addresses, the
4 KB split and the bytes read), the walker's append holds (a K or V read of
a job waits for every append write of earlier jobs), the fence inside the
walker, the Q buffers' writes, and the statistics hand-over of the output
unit, which its checker asserts (``a_free_stats``) but which has no proof.

The output unit does not reset ``word_reg`` and ``job_bf16_reg``. A reset
that lands while a BF16 job has issued the even word of a pair leaves the
pair open, and in the first cycle after reset the unit issues one
accumulator read of no job, whose word then moves down the pipeline. Task
``bmx_att_out_reset`` finds this in 3 cycles (reset with ``word_reg`` = 30
in state ``J_ROWS`` and ``job_bf16_reg`` set, expected no accumulator read
before an ``accdone``, seen ``acc_rd_valid`` in the second cycle after reset).
It stands in ``dv/formal/bmx_att_known.list``, whose tasks
``run_formal.sh`` runs and reports without failing the target, and the
other output tasks assume a reset state without it.

The concurrent twins of these properties sit in the bound checkers:
``a_k_commit``, ``a_v_commit``, ``a_k_pool_room``, ``a_v_pool_room``,
``a_k_bank_once`` and ``a_v_bank_once`` in ``bmx_att_kv_checker``;
``a_ctx_not_busy``, ``a_walk_order``, ``a_fence``, ``a_write_open`` and
``a_done_order`` in ``bmx_att_seq_checker``, with ``a_walk_ctx`` in
``bmx_att_seq_proof_checker``; and the properties of the score, value,
output and walker tasks under the same names in the
``bmx_att_*_proof_checker`` modules (the walker's block counts and first
positions excepted, because they need the job's fields). In simulation the
value unit's checker keeps a dropped block until the flush. The tests
``att_single_bf16_r8`` (seed 5), ``att_queue`` (7), ``att_random`` (11),
``att_append`` (1), ``att_order_a5`` (1), ``att_reset_traffic`` (16) and
``att_reset_first_cycle`` (17) pass with them, and so do the other tests of
``dv/tests/cases/att_regress.list`` on their listed seeds (24 tests in all,
``BENCH=att dv/scripts/run_tests.sh``). The long list and the known-issues
list were not run with them.
