Test plan
=========

The top-level testbench drives ``bmx_top`` through its two ports and
nothing else. Software is modelled by a register driver that writes
descriptors into memory and rings the doorbell, and memory by an AXI4 slave
model that holds every byte as a sparse array. Expected results come from a
transaction-level reference model written from the interface specification,
and a NumPy script recomputes every job in float64 as an independent check.
The testbench is class-based SystemVerilog under Verilator with no
methodology library.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Component
     - File
     - Role
   * - Top level
     - ``dv/tb/tb_top.sv``
     - Clock, synchronous reset, ``bmx_top``, cycle watchdog, reset-state
       checks on every output, ``+TEST`` and ``+SEED`` selection. The clock,
       interfaces, watchdog, engine ports and reset-state checks are in
       ``tb_harness.svh``, which the attention testbench top also includes.
   * - Memory image
     - ``mem_image.svh``
     - Sparse byte store. A byte never written reads as a hash of its
       address, so padding that leaks into a result is visible.
   * - AXI4 memory model
     - ``axi_memory.svh``
     - Read and write latency, random ready and valid stalls per channel,
       read responses reordered across IDs and interleaved beat by beat,
       SLVERR or DECERR by address range, protocol checks, a count of every
       byte written and a log of every burst
   * - Register driver
     - ``axil_driver.svh``
     - Single-beat AXI4-Lite reads and writes, with the write data
       sometimes offered a few cycles after the address
   * - Job and job builder
     - ``job.svh``, ``job_builder.svh``
     - Descriptor fields, packing and unpacking, operand placement at chosen
       strides and offsets, random operands in each format
   * - Reference model
     - ``ref_model.svh``
     - Validation codes, element decoding, exact group sums, FP32 rounding
       and accumulation, the epilogue and every output conversion
   * - Scoreboard
     - ``scoreboard.svh``
     - Every element of C, every completion record, write counts per byte,
       completion ordering
   * - Environment
     - ``env.svh``
     - Ring setup, submission, completion handling through ``irq``,
       ``IRQ_STATUS`` and ``RING_HEAD``, halt and resume, end-of-test checks
   * - Tests
     - ``test_*.svh``
     - One class per scenario, selected by name in ``test_select.svh``
   * - Float64 check
     - ``dv/scripts/check_float64.py``
     - Reads each job's inputs and C as dumped by the testbench and
       recomputes the job with NumPy and ml-dtypes

Running
-------

``dv/scripts/run_tests.sh BUILD_DIR [LIST] [JOBS]`` builds the testbench once
with ``--binary --timing --assert`` and runs every line of the list (a test name,
a seed and optional plusargs, whose paths under ``dv/`` are taken from the
repository root). Each test runs from random initial state
(``+verilator+rand+reset+2``) and dumps its jobs for the float64 check, which
must also pass. The last line of the output is ``N passed, N failed``, and
the script exits non-zero on any failure. ``RTL_FILES`` overrides the design
file list, which is otherwise ``rtl/bmx.f`` or every ``rtl/*.v``. The binary
takes ``+MAX_CYCLES=N`` to change the watchdog.

.. list-table::
   :header-rows: 1

   * - List
     - Contents
   * - ``dv/tests/cases/regress.list``
     - Jobs in every format through the ring, transposed operands, the
       epilogue, AXI errors, reset under traffic, halt and resume, random
       stalls, deep queues and full queues at the ports, the per-landing
       suite
   * - ``dv/tests/cases/long.list``
     - Directed shapes and sequences that run for about a minute each, run
       with the regression
   * - ``dv/tests/cases/known.list``
     - Tests that fail on the current design, each listed in the README's
       known issues. ``make test`` runs them and reports the result without
       failing.
   * - ``dv/tests/cases/perf.list``
     - The utilization runs at M = N = 512 and K = 1,024

Checks
------

Every test ends with the engine idle, ``RING_HEAD`` and ``JOB_COUNT``
equal to the software view, ``irq`` low after ``IRQ_STATUS`` is cleared and
no AXI transaction outstanding. The following checks run in every test.

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - Every byte of C equals the reference model, for every element
     - Scoreboard, when the job's record is seen
   * - Every owned byte of C is written exactly once per good job and at
       most once for a failed or interrupted job. No byte outside C and the
       completion ring is written.
     - Scoreboard, at the end, from the write count of every byte
   * - Each completion record holds its index, code, valid bit and
       ``JOB_COUNT``, and the rest is zero
     - Scoreboard
   * - A record is issued only after every C write of its job has its
       response, and a job touches C only after the previous record's
       response
     - Scoreboard, from the burst log
   * - A malformed job reads and writes nothing at its bases
     - Scoreboard, from the burst log
   * - ``irq`` is high only with a bit set in ``IRQ_STATUS``, and an error
       record comes with ``IRQ_STATUS.error``, ``STATUS.halted``, the error
       code and ``ERROR_INFO``
     - Environment
   * - Bursts are INCR, size 5, 1 to 16 beats, 32-byte aligned, within
       4 KiB, with cache ``0011`` and prot ``000``
     - Memory model
   * - At most 64 reads, 4 per ID and 8 writes outstanding, ``awid`` is 0,
       each write burst has as many beats as its AW says
     - Memory model
   * - Valid stays high and the payload stable until ready, and ``wvalid``
       stays high from the first to the last beat of a burst
     - Memory model
   * - Every valid and ready output and ``irq`` are low during reset, and
       ``rready`` is never low two cycles in a row
     - Top level
   * - INT8 results match an exact integer computation, floating-point
       results stay within the bound of the interface specification, and
       NaN and saturation codes are exact
     - Float64 check

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
   * - ``int8_32``, ``int8_64``, ``int8_96x160x320``
     - One INT8 job with natural layouts and INT32 output
   * - ``int8_edges``
     - Every combination of M, N and K from 1, 31 and 33, in queues of eight
   * - ``int8_odd_strides``
     - K = 33 and N = 33 at strides of 33 and 35, odd C strides, so that one
       beat completes two words of one short row
   * - ``int8_unaligned``
     - Operand and C bases at random byte offsets, strides that are not a
       multiple of 32
   * - ``int8_random``
     - Random shapes, strides, offsets, fences and INT32 or INT8 output,
       with random latency and jitter
   * - ``ring_wrap``
     - An 8-entry ring filled across its end and to capacity, and a tail
       written twice while jobs run
   * - ``malformed``
     - Every validation code, behind a running job and with jobs behind
       it, then resume. A descriptor with two faults gets the first code.
   * - ``ring_setup``
     - Idle-only registers refused with SLVERR while busy, then a second
       ring set up without reset starts at entry 0
   * - ``latency``
     - Dense 32×32×32 INT8, INT32 output, 200-cycle reads and 50-cycle write
       responses, timed from the ``RING_TAIL`` write to ``irq``, once at
       32-byte aligned bases and once with A at 0x10000033, B at 0x11000032
       and C at 0x1200000F. Prints ``LATENCY`` and fails if either job
       takes more than 900 cycles.
   * - ``utilization``, ``utilization_bf16``, ``utilization_e4m3``,
       ``utilization_mxfp4``
     - M = N = 512, K = 1,024, 200-cycle reads and 50-cycle write responses,
       timed from the ``RING_TAIL`` write to the last completion. Prints
       ``UTILIZATION`` and fails below 85% (80% for MXFP4 with B transposed
       under 10% random ready deassertion). ``utilization`` uses INT32
       output until BF16 is available.
   * - ``utilization_e4m3_vectors``, ``utilization_write_slow``
     - The same shape with BF16 output: E4M3 with column scale and bias, and
       INT8 with 200-cycle write responses. Both print ``UTILIZATION`` and
       fail below 85%.
   * - ``axi_read_error``, ``axi_write_error``, ``descriptor_read_error``
     - SLVERR or DECERR on an operand read in the second panel, on a C
       write or on a descriptor read of the second of four jobs. The first
       job completes, the failed job gets its error record, the last two are
       discarded and run after the resume, and a clean queue follows.
   * - ``axi_write_error_last``
     - The same queue with the error on the last C burst of the second job,
       so that its response is the last one the job waits for. The job must
       get the C write error record.
   * - ``reset_traffic``
     - Reset at three points of a four-job queue, a register write or read
       in the first cycle after reset, memory readies held high through
       reset, reset values, no traffic while disabled, and a clean queue
       afterwards
   * - ``ready_random``
     - Random INT8 queues under 10% random deassertion of every ready and
       valid of the memory model
   * - ``int8_transposed``, ``int8_random_transposed``
     - Transposed A and B, including a transposed A with 256-byte rows,
       which would put every row in one bank without the skew
   * - ``fp8_e4m3``
     - E4M3 jobs with partial groups and NaN operands in one row and one
       column
   * - ``fp8_e5m2``
     - Infinity times zero, infinities of both signs in one group and in
       different groups, a NaN operand, and tiny products that are
       truncated toward minus infinity
   * - ``mxfp4``
     - Partial MX groups, B transposed, a NaN scale on each operand, and
       the smallest and largest scales
   * - ``epilogue``
     - Every output format from INT8, E4M3 and MXFP4 inputs with ReLU, C
       input, column scale and bias, and an INT32 C input that saturates
   * - ``scale_read_error``, ``record_write_error``
     - As ``axi_read_error``, with the error on an MX scale read of an MXFP4
       job (code 0x12), or on the completion record of the second job (code
       0xFF). A failed record leaves its slot unchanged, is not counted in
       ``JOB_COUNT``, and ``RING_HEAD`` moves past it.
   * - ``record_path_big``, ``record_path_delay``
     - A 128×128×256 job followed by 32×32×32 jobs, and two 32×32×32 jobs
       whose first record response takes 150 extra cycles, with write
       responses of 50 to 300 cycles and a 400,000-cycle watchdog
   * - ``error_last_panel``
     - SLVERR on an A read in the last panel of a 64×64×512 job, returned
       1,500 cycles late so that the next job is already loading. After the
       resume the discarded jobs write C exactly once.
   * - ``malformed_prefetched``
     - A malformed descriptor behind a long job with two descriptors behind
       it already fetched, then resume
   * - ``error_queue_drain``
     - SLVERR on the first A read of the second of 28 jobs, with the first
       job's record response held 400 cycles. The jobs offered while the
       sequencer drains are discarded and run once after the resume. Up to
       the error record, no descriptor more than eight entries past
       RING_HEAD is read, and the error record is issued at most one read
       latency and 50 cycles after the later of the error response and the
       first record's response, a bound that does not depend on the length
       of the queue.
   * - ``int8_thin``, ``mxfp4_thin``
     - M = 480 with N = 32 and the mirror shape in INT8 with K of 300 and
       520, and MXFP4 with B transposed at M = 32, N = 480, K = 256 and
       with A transposed at M = 480, N = 32
   * - ``mxfp4_then_int8``
     - MXFP4 at M = N = 128, K = 352 with natural A, followed in the same
       doorbell by an INT8 job with transposed A
   * - ``chain``
     - An INT8-output job whose C is A of the next, fenced job, and two
       jobs on one C target, where the second is held by the C gate
   * - ``queue_deep``
     - Seven mixed shapes in one doorbell, at least four descriptors
       fetched before the first record, then seven more across the ring end
   * - ``irq_control``
     - ``IRQ_ENABLE`` masking of done and error, and ``CTRL.enable``
       cleared with seven jobs queued. Every descriptor read before the
       engine goes idle is completed, and the rest run once enable is set
       again.
   * - ``int8_blocks``
     - Three INT8 jobs of several blocks and K panels each (200×168×600,
       168×200×520 with A transposed, 288×40×300 with B transposed and INT8
       output)
   * - ``int8_large_sums``
     - INT8 jobs whose first 1,025 to 1,060 K steps are all ±127 or −128, so
       every INT32 sum is past 2^24 and rounds on its way to FP32, with FP32
       output, BF16 output with column scale, and ReLU
   * - ``early_resume``
     - ``CTRL.resume`` written as soon as the error record appears in
       memory, before its response and the interrupt, with 250-cycle
       reads. The resume is taken and the discarded jobs run without a
       second one.
   * - ``axi_error_early_beat``, ``axi_error_early_beat_decerr``
     - Two 64×64×256 INT8 jobs behind one RING_TAIL write. Beat 0 to 4 of
       a 16-beat read of the first job answers SLVERR (DECERR) and the rest
       of that burst is held back 120 to 300 cycles while other IDs return
       data. No request of either job may be newly offered more than 5
       cycles after the error beat's handshake (Interface specification,
       Errors). Then the error record, the halt, the resume and both jobs
       again.
   * - ``error_record_owed``
     - SLVERR on an A read of the second job while the first job's record
       response is held 800 cycles, so every read has returned before that
       response. The two discarded jobs, one with C input and one with the
       fence, run after the resume behind the error record.
   * - ``poison_aw_write``, ``poison_aw_read``, ``poison_aw_next_read``,
       ``poison_w_write``, ``poison_w_read``, ``poison_w_next_read``,
       ``poison_sweep``
     - An error response held by the memory model and released at a set
       offset from a C address or beat that the model grants, swept over a
       window of offsets with and without a full write buffer, under 10%
       random ready deassertion. The error is a C write response, a read of
       the storing job or a read of the job behind it. Every point is
       checked in full before the next (see Poison timing on the
       verification page).

Directed tests of errors, full queues, reset and formats
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests drive one case each from the interface specification and check
what it states at the ports. The occupancy checks count bursts in the
memory model from the AR, AW, R and B handshakes.

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario and checks
   * - ``vector_read_error_slverr``, ``vector_read_error_decerr``
     - SLVERR or DECERR on the bias of column 200 of a 256×256×64 job with
       column scale and bias, which is read for its second block after the
       first block's C has been written (checked from the burst log). The
       job gets code 0x13 and ``ERROR_INFO`` names the response. The two jobs
       behind it are discarded and run after the resume, then three more
       jobs with C input, scale, bias and ReLU run. Every later job writes
       its C exactly once and no byte outside C and the completion ring is
       written.
   * - ``c_input_read_error_slverr``, ``c_input_read_error_decerr``
     - As above with the error on the C input of row 200 of a 256×256×64
       job with C input (code 0x14)
   * - ``write_buffer_full``
     - ``AWREADY`` held low for 3,000 cycles from the first C burst, with
       300-cycle write responses, under three jobs with many C bursts. At
       most the address offered as the hold begins is taken during the hold,
       ``wvalid`` stays high inside a burst, and afterwards exactly 8 write
       bursts are in flight at the peak, never more.
   * - ``c_input_ring_full``
     - C input of 2 KiB and 1 KiB row segments whose reads take 400 extra
       cycles. The C-input beats in flight, summed from the read log, stay
       within the 256-beat ring and reach at least 128.
   * - ``read_contexts_full``
     - A 256×256×256 job under 600-cycle reads with eight jobs behind it.
       64 read bursts are in flight at the peak with four on each of the 16
       IDs, and between five and eight descriptors are read before the first
       record.
   * - ``reset_first_cycle``
     - A register write and a register read of one offset held valid
       through the last reset cycles and into the first cycle after reset,
       three times with jobs in flight before the reset and the memory
       model's readies high through it. Neither port completes a handshake
       while ``rst_n`` is low, ``rready`` is high in the cycle after the
       edge that ends reset, both accesses complete with OKAY, and the read
       returns the value before the write when both are taken in one cycle.
       A clean queue follows.
   * - ``format_transpose``
     - INT8, E4M3, E5M2 and MXFP4, each with natural and transposed A and
       B, with partial groups
   * - ``bank_stride_formats``
     - For each input format, transposed A and B whose row stride is a
       multiple of 256 bytes (natural 256-byte rows, and strides of 512 and
       768 bytes), which a flat placement would put in one bank
   * - ``mxfp4_1x16``
     - MXFP4 with M = 32, N = 512, K = 1,024 and B transposed, the 1 × 16
       block with Kp = 192
   * - ``k_split``
     - For each input format, K split at a group boundary into two jobs,
       the second with C input on the first one's C, and the same product
       as one job. The split C equals the single job's C exactly for INT8
       and within the sum of the two jobs' rounding bounds for the float
       formats. The C gate is checked from the burst log.
   * - ``epilogue_narrow_c``
     - FP32, BF16 and E4M3 output at N of 1, 31 and 33, with and without C
       input and column scale, at C bases 1 to 31 bytes past a beat and odd
       C strides. Every byte of the beats around C keeps its value.
   * - ``epilogue_values``
     - E5M2 input with each step of the epilogue, column scale alone and
       bias alone for every input format, and for every input and output
       format column vectors and C inputs that give signed zeros, rounding
       ties of every output format, saturation, overflow to infinity, NaN
       and infinite inputs and subnormal values, with and without ReLU

Cover points
------------

.. list-table::
   :header-rows: 1

   * - Cover point
     - Tests
   * - K, M and N of 1, 31 and 33, and a partial MX group
     - ``int8_edges``, ``mxfp4``
   * - Two words of one short row completed by one beat
     - ``int8_odd_strides``
   * - A transposed stride that maps every row to one bank without skew
     - ``int8_transposed``, ``bank_stride_formats``
   * - Read data of different IDs interleaved beat by beat, and 64 reads
       outstanding
     - every test (the memory model reorders by default)
   * - A row split at a 4 KiB boundary
     - ``int8_unaligned``, ``int8_random``
   * - Write data offered before its address
     - every test that writes C
   * - Ring wrap, a full ring, and a tail written while jobs run
     - ``ring_wrap``
   * - Each validation code, each AXI error source and each response type
     - ``malformed``, ``axi_read_error``, ``axi_write_error``,
       ``descriptor_read_error``, ``scale_read_error``,
       ``record_write_error``, ``vector_read_error_slverr``,
       ``vector_read_error_decerr``, ``c_input_read_error_slverr``,
       ``c_input_read_error_decerr``
   * - E5M2 infinity, E4M3 NaN and an E8M0 NaN scale
     - ``fp8_e5m2``, ``fp8_e4m3``, ``mxfp4``
   * - Reset with reads, writes and records in flight
     - ``reset_traffic``
   * - A record held behind slow write responses with the next job's C
       waiting
     - ``record_path_big``, ``record_path_delay``
   * - An error while the next job loads, and a malformed descriptor with
       the next one fetched
     - ``error_last_panel``, ``malformed_prefetched``
   * - Panel rows padded to whole words in thin blocks
     - ``int8_thin``, ``mxfp4_thin``
   * - Read-after-write through a fence and write-after-write through the
       C gate
     - ``chain``, ``k_split``
   * - 64 reads in flight on 16 IDs, 8 writes in flight, ``AWREADY`` held
       low and a full C-input ring
     - ``read_contexts_full``, ``write_buffer_full``, ``c_input_ring_full``
   * - A register access in the first cycle after reset
     - ``reset_traffic``, ``reset_first_cycle``
   * - A poison bit rising in the cycle of a burst header handshake, or
       while a beat waits for a full write buffer
     - the poison tests, counted by the cover points ``c_poison_header``,
       ``c_poison_beat_held`` and ``c_drop_before_beats`` rather than reached
       by construction (see Poison timing on the verification page)

The cover points above are reached by construction. Those collected as
coverage data are listed under Functional coverage. The ``cover property``
statements of the bound checkers and the bins of the testbench's covergroups
are counted by ``make coverage`` (see the verification page).

Random generation
-----------------

The random tests draw every job from the constraints of the job class
(``job.svh``) with ``randomize()``, which takes scalar fields only. The
job builder then places the operands and fills their bytes with
``$urandom``, because Verilator's solver is slow (about ten draws a second
here) and mishandles array sizes. Each test also draws one memory profile
(``memory_profile.svh``) and prints it with every job, so that a failing
seed can be read from its log.

.. list-table::
   :header-rows: 1

   * - Field
     - Constraint and weight
   * - Input format
     - Uniform over the formats the test allows
   * - Output format
     - Uniform over FP32, INT32, BF16, E4M3 and INT8
   * - Transpose A, transpose B
     - Each transposed one draw in three
   * - M and N
     - 1 (weight 2), 31, 32, 33, 63, 64 and 65 (weight 1 each), or uniform
       from 1 to the test's limit (weight 8)
   * - K
     - As M, plus a last group that is not full (K above 33 and not a
       multiple of 32, weight 3), with weight 5 for the uniform draw. With
       MXFP4 input this is the partial MX group.
   * - Size budget
     - A shape whose M·N·K exceeds the test's budget has its largest
       uniform dimension halved until it fits, so the edge values stay
   * - Strides of A and B
     - Dense (weight 4), odd and at least one byte longer than the row
       (2), a multiple of 256 bytes (2), or up to 316 bytes longer than the
       row (2). A multiple of 256 bytes puts every row in one bank under a
       flat placement, and with a transposed operand it gives the case of
       the design review.
   * - C stride
     - Dense (4), odd (2), a multiple of 256 bytes (1), or longer than the
       row (3)
   * - Base of A, B and C
     - 32-byte aligned (3), at a random byte offset (3), or placed so
       that the first row crosses a 4 KiB boundary (2)
   * - C input, column scale, bias, ReLU
     - Each set one draw in four
   * - Fence
     - Set one draw in eight
   * - Operand values
     - Random codes of the format (weight 5); a few NaN, infinity, zero,
       subnormal and extreme operands, NaN, zero and extreme MX scales, and
       NaN, infinity and saturating C inputs (2); a quarter of the
       operands at the largest magnitudes with large MX and column scales,
       so that every output format saturates (2); half of the operands zero
       or subnormal with small scales (1)

Every region is allocated after the previous one with at least 64 bytes
between them, so no C overlaps another job's inputs and no two regions
share a 32-byte beat.

.. list-table::
   :header-rows: 1

   * - Memory profile field
     - Constraint and weight
   * - Read latency
     - 1 to 10 cycles (2), 11 to 80 (4), 81 to 199 (2), or 200 (2), plus
       a jitter of 0 (2) or 1 to 60 cycles (3)
   * - Write response latency
     - 1 to 10 cycles (3), 11 to 60 (4) or 61 to 200 (2), plus a jitter of
       0 (2) or 1 to 40 cycles (3)
   * - Ready and valid deassertion, separately for AR, R, AW, W and B
     - None (4), 1 to 20% of cycles (4), or 21 to 50% (1)
   * - Read responses reordered across IDs
     - On (3) or in issue order (1)
   * - Read beats of different IDs interleaved
     - On (3), or each burst returned whole (1)

.. list-table::
   :header-rows: 1

   * - Test
     - Jobs
   * - ``random_int8``, ``random_fp8``, ``random_mxfp4``, ``random_mixed``
     - Four rounds of one to fifteen jobs in a ring of 4 to 16 entries, in
       INT8, E4M3 and E5M2, MXFP4, or every format. Free dimensions up to
       160, at most 800,000 MACs a job.
   * - ``case_NAME``
     - The rounds, jobs, errors and memory profile of
       ``dv/tests/cases/NAME.case``, with operand bytes drawn from the seed
   * - ``random_errors``
     - Seven rounds with free dimensions up to 96. In every round one job
       gets SLVERR or DECERR on one byte that it must access, taking the
       access kinds (descriptor, operand, MX scale, column scale or bias, C
       input, C write, completion record) in turn. The failed job gets its
       code, the jobs behind it run after the resume.
   * - ``random_long``
     - Eight rounds with free dimensions up to 400, at most 12 million MACs
       a job
   * - ``random_errors_long``
     - As ``random_errors`` with fourteen rounds, so that every access kind
       meets both responses, and dimensions up to 200
   * - ``case_coverage_errors``, ``case_coverage_formats``
     - Case files that reach the cover points the regression's seeds
       miss: SLVERR on a descriptor, a column scale and a C input read,
       E5M2 to E4M3 and INT32 output, both operands transposed, and a
       transposed A with a longer even stride
   * - ``case_c_input_then_load``
     - Two INT8 jobs to INT32 in one doorbell, 48 × 40 × 100 with C input and
       then 48 × 40 × 196 without, so that the loads of the second job start
       while the C input of the first is read. It once stopped on the request
       hold check of the address generators.
   * - ``case_vector_two_blocks``
     - One INT8 job to INT32, 128 × 256 × 32 with column scale, which takes
       two blocks. It once stopped on the vector check of the address
       generators.

Two assertions of the bound checkers stopped most seeds of the random tests
at first. The request hold check found a design fault (the address
generators let a C input read take the request port from a load request
already on offer, now fixed) and also lacked the allowed withdrawal of a
poisoned job's request. The vector check of the address generators was a
checker fault: it rejected a pending vector read of the next block while the previous block's
rows were still walked. A third, ``case_record_error_deep``, stopped on the
sequencer's job hold check, which lacked the same allowed withdrawal. After
the fixes every seed and case that had failed passes, and all of them run in
the regression (``random_long`` and ``random_errors_long`` in the long
list). Their reduced cases (``case_vector_blocks``,
``case_c_input_then_scale``) stay in the regression.

A random test prints its memory profile and every round in the case file
format, so a failing seed becomes a case file by copying those lines from
its log. A case file holds these lines (``#`` starts a comment):

.. list-table::
   :header-rows: 1

   * - Line
     - Fields
   * - ``profile``
     - Read latency and jitter, write response latency and jitter, stall
       percentages of AR, R, AW, W and B, reorder, interleave
   * - ``round``
     - Starts the jobs of one doorbell, which must hold at least one job
   * - ``job``
     - M, N, K, input and output format, transpose A and B, ReLU, C input,
       column scale, bias, fence, the A, B and C strides in bytes (never
       zero), the offsets of the A, B and C bases in their 4 KiB pages (-1
       places the base at a free beat boundary), and the value mix (0 plain,
       1 special, 2 large, 3 small)
   * - ``error``
     - Access kind (0 descriptor, 1 operand, 2 MX scale, 3 column scale or
       bias, 4 C input, 5 C write, 6 completion record) and response (2
       SLVERR, 3 DECERR) for one byte of the job above, at most one in a
       round

To narrow a failure by hand, the binary takes ``+INPUTS=`` and
``+OUTPUTS=`` (format masks), ``+TRANSPOSE=`` (bit 0 A, bit 1 B),
``+EPILOGUE=`` (bit 0 ReLU, 1 C input, 2 column scale, 3 bias),
``+FENCE=``, ``+A_STRIDE=``, ``+B_STRIDE=``, ``+C_STRIDE=`` (0 dense,
1 odd, 2 multiple of 256, 3 longer), ``+PLACEMENT=`` (0 aligned,
1 unaligned, 2 crossing 4 KiB), ``+VALUES=``, ``+MAX_DIMENSION=``,
``+ROUNDS=`` and ``+JOBS=``. Each holds its field for every job of the run.

Functional coverage
-------------------

The job class and the memory model carry covergroups. The environment
samples the job covergroup for every well-formed job that it queues, in
every test, and the memory model samples its port covergroup in every
cycle out of reset and its error covergroup on every error response.
Verilator collects them when the testbench is built with
``--coverage-user``, which ``run_tests.sh`` takes through ``VFLAGS``:

::

   VFLAGS=--coverage-user dv/scripts/run_tests.sh build/cov dv/tests/cases/regress.list 2

Every run then writes ``coverage.dat`` in its own folder, and
``verilator_coverage`` merges and reports them. Verilator ignores
``binsof`` and ``ignore_bins``, so no cross contains a combination that
cannot happen. The access kind of an error therefore names its channel,
and the channel is a cover point of its own.

The job covergroup (``job_cg``) holds these cover points. Each cross
contains every combination of its cover points' bins.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
     - Reached by
   * - ``input_format``, ``output_format``
     - every input format, every output format
     - ``epilogue``, the random tests
   * - ``a_layout``, ``b_layout``
     - natural, transposed
     - ``int8_transposed``, the random tests
   * - ``input_by_output``
     - input format × output format (20)
     - ``epilogue``, ``random_errors``, ``case_coverage_formats``
   * - ``input_by_transposes``
     - input format × A layout × B layout (16)
     - ``random_errors``, ``case_coverage_formats``
   * - ``m_size``, ``n_size``, ``k_size``
     - 1, 2 to 30, 31, 32, 33, 34 to 62, 63, 64, 65, above 65
     - ``int8_edges``, ``int8_random``, the random tests
   * - ``k_last_group``, ``last_group_by_input``
     - whole or partial last group, for every input format (a partial MX
       group for MXFP4)
     - ``random_mixed``, ``epilogue``, ``mxfp4``
   * - ``c_input_flag``, ``column_scale_flag``, ``bias_flag``,
       ``relu_flag``, ``fence_flag``
     - off, on
     - ``epilogue``, ``chain``, the random tests
   * - ``c_input_by_output``, ``column_scale_by_output``,
       ``relu_by_output``
     - output format × flag (10 each)
     - ``epilogue``
   * - ``a_stride_class``, ``b_stride_class``, ``c_stride_class``
     - dense, odd, multiple of 256 bytes, longer and even
     - ``random_errors``, the random tests
   * - ``a_stride_by_layout``, ``b_stride_by_layout``
     - layout × stride class (8 each). A transposed operand with a
       stride that is a multiple of 256 bytes is the bank case of the
       design review.
     - ``random_errors``, ``int8_random``
   * - ``base_alignment``
     - every base aligned to 32 bytes, some base unaligned
     - ``int8_unaligned``, the random tests
   * - ``row_crosses_4k``
     - a row of A, B or C crosses a 4 KiB boundary
     - most tests

The memory model's port covergroup (``port_cg``) is sampled in every
cycle.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
     - Reached by
   * - ``reads_in_flight``
     - none, 1 to 15, 16 to 63, all 64
     - every test
   * - ``read_ids_busy``
     - none, 1 to 15, all 16 IDs
     - every test
   * - ``read_id_full``
     - four bursts outstanding on one ID
     - most tests
   * - ``writes_in_flight``
     - none, 1 to 7, all 8
     - every test
   * - ``read_address_stalled``, ``write_address_stalled``,
       ``write_data_stalled``
     - ``arvalid``, ``awvalid`` or ``wvalid`` held against a low ready
     - ``ready_random`` and the random tests with stalls
   * - ``write_data_first``
     - a W beat accepted before the AW of its burst
     - the random tests with AW stalls
   * - ``read_data_paused``
     - ``rready`` low with ``rvalid`` high (the pending-word cycle)
     - most tests
   * - ``read_beats_interleaved``
     - a beat of one ID while a burst of another ID is part sent
     - most tests

The error covergroup (``error_cg``) is sampled on every error response.
The access kind is looked up from the regions that the environment
registers for each job and ring.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
     - Reached by
   * - ``response``, ``channel``
     - SLVERR, DECERR; read, write
     - ``random_errors``
   * - ``access``
     - descriptor read, operand read, MX scale read, column scale or bias
       read, C input read, C write, completion record write
     - ``random_errors``, ``axi_read_error``
   * - ``response_by_access``
     - response × access (14)
     - ``random_errors``, ``case_coverage_errors``, ``error_last_panel``,
       ``scale_read_error``

The tests named hold hits in their coverage files. ``make coverage`` reads
every run of the regression and long lists, in which all 238 cover points are
hit (see the verification page).

Readings of the specification
-----------------------------

The reference model takes the following readings where the interface
specification leaves room.

* An INT32 C input added to an FP32 value is converted to FP32 with round
  to nearest even, because not every INT32 is exact in FP32.
* A negative value that rounds to zero in E4M3 output keeps its sign
  (0x80), as IEEE 754 does for the other floating-point formats.
* The latency is counted from the cycle in which both the address and
  the data of the ``RING_TAIL`` write have been accepted to the first cycle
  in which ``irq`` is seen high. The utilization uses the same start and
  the ``irq`` of the last completion as its end.
* A write burst that gets an error response is taken not to change
  memory. Its bytes still count as written by the engine.
* A completion record that gets an error response is not counted in
  ``JOB_COUNT``, because the register counts records written. The job
  behind that record wrote all of its C, which is checked.
* At most eight descriptors past ``RING_HEAD`` are fetched (four held
  and four running), so clearing ``CTRL.enable`` while fourteen long jobs
  are queued in a 16-entry ring must leave some of them unfetched. The
  entry at ``RING_HEAD`` itself is not counted, because a job whose record
  is still on its way can stay at ``RING_HEAD`` while four later jobs run.
  The host checker asserts the bound on every descriptor request
  (``a_dq_ahead``), in every test and during error handling.
