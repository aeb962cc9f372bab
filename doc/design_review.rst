Design review
=============

The architecture was reviewed against the requirements before any RTL was
written. Each row below is a failing case that was worked through by hand, the
fix that went into the design, and the test or run that now covers it. Rows 11
to 14 come from a second review of the plan, and rows 15 to 18 from a review
of the streamed write contract and the two load walkers. A test named here runs in
``make test`` (the regression and long lists) unless the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 26 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - The panel depth Kp was sized in bytes, but panel rows occupy whole
       32-byte words. MXFP4 with M = 32, N = 512, K = 1,024 and B transposed
       gave a 1 × 16 block with Kp = 224 and 272 words per bank. INT8 with
       M = 480 and N = 32 overflowed the same way.
     - high
     - The Kp table counts words per bank, ceil(rows/8) × ceil(row bytes/32)
       for each operand, at most 256 in all. MXFP4 Kp is a multiple of 64.
     - ``int8_thin`` (480 × 32 and 32 × 480), ``mxfp4_thin`` and
       ``mxfp4_1x16`` (the shape of the finding). The scratchpad checker
       asserts that every address stays inside its panel.
   * - 2
     - A beat can complete two words of one short unaligned row, and both
       belong to one single-port bank (INT8 natural A with K = 33 and a stride
       of 33, or N = 33 with a B stride of 33).
     - high
     - The second word waits in a one-word pending register and RREADY is low
       for that cycle.
     - ``int8_odd_strides``, with the scratchpad checker's bank-conflict
       assertion and the testbench's RREADY check on
   * - 3
     - A completion record could wait behind held data bursts of the next job,
       which wait for that record, and the engine hangs (a 128×128×256 job and
       then a 32×32×32 job, or two 32×32×32 jobs with the first record's
       response delayed).
     - high
     - Completion records have their own one-beat path, served ahead of data
       bursts whose address has not been issued.
     - ``record_path_big`` and ``record_path_delay``, with write responses of
       50 to 300 cycles under the cycle watchdog
   * - 4
     - On an error the state of later jobs was undefined. A later job with C
       input could write part of C before the halt and again after the
       resume, and late beats could land in buffers of the restarted job.
     - high
     - The failing job and every later accepted job are poisoned. A C gate
       opens only after a good record of the previous job. Buffers, slots and
       IDs are freed, and the halt is set, only when every issued transaction
       has finished. The resume restarts at the next descriptor with an empty
       pipeline.
     - ``error_last_panel``, ``malformed_prefetched``, ``chain`` and
       ``make model`` (both models, the pipeline model with a second job
       that has C input). The later job of ``error_last_panel`` has no C
       input. ``make formal`` task ``bmx_seq_own`` proves to 20 cycles that
       no load reaches a half under compute (``a_load_free_half``), that
       stores wait at the C gate (``a_store_gate``) and that the flush
       waits for every unit and every issued read and write
       (``a_flush_idle``). Task ``bmx_seq_clean`` (``a_done_clean``) found
       that a job whose last write response was an error got a good done.
       The sequencer now holds the done in that cycle, and the test
       ``axi_write_error_last`` repeats the case.
   * - 5
     - Infinity times zero was not NaN (E5M2 A(0,3) = +inf, B(3,0) = +0).
     - high
     - The cell raises the group's NaN flag when an infinite operand meets a
       zero.
     - The array unit test, which runs every code pair of every format. The
       top-level ``fp8_e5m2`` test includes the case.
   * - 6
     - Accumulator read-modify-write and tile drain met on one single-port
       macro, and the array cannot wait.
     - high
     - Read-modify-write takes two fixed phases of an 8-cycle frame. The drain
       uses the other phases and alternates between two row units.
     - The row accumulate checker's port assertion, on in every top-level test
       and in ``utilization``. ``make formal`` task ``bmx_row_acc`` proves,
       unbounded, that read-modify-write uses only frame phases 6 and 0 and
       never meets a drain read in an odd phase (``a_port_exclusive``), and
       task ``bmx_racc_drain`` that the drain reads each unit only in its odd
       phases (``a_read_phase``, bounded at 14 cycles).
   * - 7
     - The write side was missing from the budget. With BF16 output and a C
       stride of 1,024 bytes each tile row left as a 2-beat burst.
     - medium
     - C leaves by block row, so a row segment is one burst of bn × 32
       elements.
     - ``utilization`` with 50-cycle write responses, and
       ``utilization_write_slow`` (``make test-perf``) with 200-cycle write
       responses
   * - 8
     - About two 32-bit adds per stage do not fit the 2.22 ns clock, and the
       cell's 54-bit group-sum loop could not be pipelined.
     - high
     - At most one 32-bit add plus about 0.5 ns of mux or shift per stage. The
       group sum is kept in split-carry form and resolved at the row end.
     - ``make synth`` times the full-size design before placement. Every
       endpoint in the array meets timing (worst +995 ps), and the failing
       endpoints all start at input ports of the AXI master and the host
       (Physical design and timing, Full-size synthesis).
   * - 9
     - The 32×32×32 latency budget had about 50 cycles of margin.
     - medium
     - Rows drain as soon as their values are final, the collection path adds
       a few cycles, and the target is measured with dense layouts and INT32
       output.
     - ``latency`` measures 863 cycles at aligned bases and 865 at
       unaligned ones. The figure with strided C has not been measured.
   * - 10
     - The full array is over a million cells, and nothing in the plan could
       be laid out at a smaller size.
     - medium
     - The array's rows and columns and the number of row units are
       parameters. Layout runs unit by unit at reduced size.
     - ``make lint`` builds the array at 4 × 4, and the array unit test runs
       4 × 4, 8 × 8, 5 × 20 and 4 × 32. ``make pnr`` routes unit by unit
       and has routed the sequencer and one row unit so far.
   * - 11
     - The 3 KiB MX scale RAM overflows for blocks 13 to 15 tiles wide (MXFP4,
       B transposed, M = 32, N = 480, K = 256 gives a 1 × 15 block with
       Kp = 256 and 3,840 scale bytes).
     - high
     - Each scale RAM holds 4 KiB (8 groups of 16 tiles).
     - ``mxfp4_thin`` (that shape and its mirror with A transposed)
   * - 12
     - A resume written after the error record but before the halt was set
       would be lost and the ring would hang.
     - medium
     - The halt is set before the error record is issued, and a resume while
       halted is remembered until the record's response.
     - ``early_resume``
   * - 13
     - Setting up a new ring without a reset kept the old head, so stale
       descriptors ran.
     - high
     - A write to RING_BASE or RING_SIZE sets the head, the tail and the fetch
       pointer to 0.
     - ``ring_setup`` (rings of 8, 4 and 2 entries without a reset)
   * - 14
     - An MXFP4 job whose last panel has an odd number of groups, followed with
       no gap by an 8-bit job with a K-major operand, overwrote skew buffer
       nibbles that lane 31 had not yet read.
     - high
     - The skew buffer holds unpacked one-byte codes, and every group owns the
       32 positions of its own output window, so any sequence of formats and
       orientations can follow without a gap.
     - ``mxfp4_then_int8`` (MXFP4 128 × 128 × 352, then INT8 with
       transposed A)
   * - 15
     - With beats streamed into the write buffer, an accepted header whose
       beats are still in the epilogue when its job is poisoned would be left
       waiting for beats that are dropped, and the engine would hang (a full
       buffer with WREADY low, then SLVERR on an earlier burst).
     - high
     - A beat is committed once it enters the epilogue's output queue and is
       always handed over. A header is formed only after its last beat is
       committed, and only ``wq_drop`` of an offered header may change.
     - ``axi_write_error``, ``c_input_read_error_slverr`` and
       ``c_input_read_error_decerr``, and the AXI unit testbench, which drops
       bursts whose header comes before, with or after its beats. The poison
       tests (``poison_aw_*``, ``poison_w_*`` and ``poison_sweep``) sweep a
       held error response from −14 to +10 cycles around a C address or
       beat, with and without a full write buffer. The epilogue checker's
       cover point ``c_poison_header`` saw a poison bit rise in the cycle of
       a header handshake of its tag in 6 of their 300 points, all of which
       passed. The verification page gives the counts of each test.
   * - 16
     - A drop header that counted only the beats already handed over would
       leave a beat on offer unclaimed, and it could later be written as the
       first beat of the next job's burst. An open burst with no beat handed
       over would need a header of zero beats.
     - high
     - A drop header claims every committed beat of the open burst, including
       a beat on offer. A burst is open only once a beat is committed, so no
       header claims zero beats.
     - As row 15. The cover point ``c_poison_beat_held`` saw a poison bit
       rise while a beat waited with ``wd_ready`` low 50 times, and
       ``c_drop_before_beats`` a drop header accepted ahead of some of its
       beats 95 times, and every point passed.
   * - 17
     - The halt rule on the interface page (every issued write has its
       response) could be met while a header with buffered beats was still
       waiting to be issued, so a C write could follow the error record.
     - low
     - The interface page now asks for every C burst whose data was produced
       to be issued and answered, or discarded. The design waits for every
       unit to be idle before the flush, which already covered this.
     - ``axi_write_error``, ``error_last_panel`` and the poison tests. The
       testbench's write-order monitor checks in every top-level test that
       no read is outstanding when an error record is issued and that no C
       write or read follows it before the resume.
   * - 18
     - With two load walkers the B side can finish a panel before the A side
       (a 4 × 1 block with a long A stride), so a sequencer that closed a half
       on the last ``ld_issued`` would read missing A rows.
     - low
     - A half is loaded only when every kind it loads has reported its issue
       count and has as many completions.
     - ``int8_thin`` and ``mxfp4_1x16``, and the sequencer's bounded proof
       (``make formal``, compute only on a loaded half)

Attention engine
----------------

The attention engine's plan was reviewed in the same way before its RTL was
written. Rows A1 to A6 are its findings. The engine's ordering protocol was
then model-checked (``make model``, model ``bmx_att_order``), and the model's
counterexamples with one rule removed are listed in the attention engine's
verification page. A row that names no top-level test waits for the features
that are not yet verified at the top level (README, Known issues).

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 26 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - A1
     - The last block's positions outside the slice set the V alignment
       (L = Lseq = 17, P = 16, D = 64, E4M3, positions 17 to 31 holding 448
       or a NaN of a freed sequence), so position 16's value was shifted out
       or its dimension turned NaN although those positions are masked.
     - high
     - Only positions inside the slice are read. The rest of the slot reads
       as zero and is left out of exponent tracking, so the V block exponent
       is taken over the slice alone.
     - ``att_a1`` (L = 17 and L = 33 with the unused positions of the pages
       filled with large values and NaNs), against the reference model and
       the float64 check
   * - A2
     - The write gate and the own-append hold deadlock with K one block ahead
       across jobs: job j with L = 64, then job j + 1 with Lseq = L = 5 and
       append. K0 of job j + 1 waits for its append, which waits for job j's
       record, which waits for job j's last V, queued behind K0 of job j + 1.
     - high
     - The walker issues job j's last V rows before any read of job j + 1,
       and a read held by an ordering rule never holds back a read of an
       earlier job.
     - ``make model``: ``bmx_att_order`` holds with the rule and finds this
       deadlock without it. ``att_order_a2`` runs the sequence at the top
       level under the cycle watchdog (job j with L = Lseq = 64, then job
       j + 1 on the same pages rolled back to L = Lseq = 5 with append).
   * - A3
     - In partial mode a row can see no position in the whole job (causal,
       T = 8, G = 2, Lseq = 4,100, S = 4,096, L = 4), and its O came from
       whatever an earlier job left in the accumulator.
     - medium
     - Each row has a seen bit. An unseen row writes +0 for O and
       (m, l) = (−inf, +0), and the first visible block writes the
       accumulator without reading it.
     - ``att_a3``: this case in partial mode on BF16, E4M3 and E5M2 caches,
       each after jobs of the same shape (R = 16, D = 128) whose accumulator
       words hold NaNs and values near 2^39. Rows with τ = 0 to 3 must write
       +0 in every O element and (−inf, +0), and the other rows must match
       the reference model and the float64 check.
   * - A4
     - T above Lseq with append passed the check (Lseq = 1, T = 2), so the
       append position −1 wrapped and wrote K and V rows at an address read
       256 KiB past the block table.
     - medium
     - T above Lseq is malformed (code 0x01), and no position arithmetic
       wraps.
     - ``att_malformed``, whose memory model checks that no byte changes
   * - A5
     - A later job's append wrote before an earlier job's error: job j
       (L = 64), then job j + 1 rolled back to Lseq = 50 with append at
       position 49. The append left about 200 cycles before job j's O burst
       got SLVERR, so the cache changed although job j failed.
     - medium
     - A job's writes, and its append source reads, start only after the
       previous job's record has its OKAY response.
     - ``make model`` (the model finds the case with the gate removed), and
       ``att_order_a5``: SLVERR on job j's first O burst while job j + 1
       appends over rows that job j reads. Job j gets code 0x18, job j + 1
       writes nothing and the cache rows stay unchanged until the resume,
       after which job j + 1 completes. ``att_rollback_gate`` checks at the
       ports that job j + 1 had started while job j's reads of those rows
       were out and that its append source reads and writes follow job j's
       record response. ``att_rollback_o_decerr``,
       ``att_rollback_read_error`` and ``att_rollback_record_error`` fail
       job j with DECERR on its first O burst, SLVERR on its late V read and
       SLVERR on its record (fatal) instead, and check that no byte outside
       job j's own writes changes and that job j + 1 reads no append source
       before the resume.
   * - A6
     - At D = 64 E4M3 in the vLLM layout a K or V row is a 2-beat burst, so
       64 read bursts in flight cover only 128 of the 200 beats that
       200-cycle reads need, capping the read port near 64%.
     - low
     - The engine's instance of the AXI master keeps 128 read bursts in
       flight (16 IDs × 8).
     - The walker's own bench measured 97.0% of the read port at D = 64
       E4M3 with one request per row. At the top level ``att_vllm_d64_perf``
       (``make test-att-perf``) keeps the read port busy 93.4% of the cycles
       for L = 4,096, P = 16, R = 8 with eight heads in each token slot, with
       128 read bursts in flight at the peak.
