Attention engine microarchitecture
==================================

The attention engine is built from nine units around one AXI4 master. The
host interface fetches and checks descriptors and hands jobs to the
sequencer, which gives each job one of two contexts. A context owns a Q buffer
and an accumulator buffer. The page walker reads the block table, Q and the K
and V rows of each block into rings of block slots in the KV buffer. The score
unit forms the scores of 8 rows at a time, the softmax unit turns them into
probabilities and correction factors, and the value unit accumulates P·V into
the context's accumulator. The output unit normalizes the accumulator and
writes O, the statistics and the appended rows. Everything runs on one clock
with one synchronous reset.

.. code-block:: text

     AXI4-Lite                                                     irq
         |                                                          ^
   +-----v--------------------------------------------------------+-+
   | bmx_att_host: registers, ring, prefetch, check, records      |
   +-----+------------------------------------------------^-------+
         | jobs                                     dones |
   +-----v------------------------------------------------+-------+
   | bmx_att_seq: contexts, write gate, fence, poison, order      |
   +--+-------------+--------------------------------------+-----+
      | start       | ctx broadcast to every unit          |
   +--v----------+  |    +----------+   +-----------+   +--+-------+
   | bmx_att_walk|--+--->| bmx_att_ |-->| bmx_att_  |-->| bmx_att_ |
   | table, Q,   | K, V  | qk       | s | softmax   | P | pv       |
   | K, V reads  | slots | 8 lanes  |   | m, l, exp2|   | acc      |
   +--+----------+  +----+----------+   +-----------+   +--+-------+
      |             |  bmx_att_kv: K and V rings           | acc
      |             +--------------------------------------+ reads
      | reads                      +---------------------+ |
      |                            | bmx_att_out: 1/l, O, <-+
      |                            | statistics, append  |
   +--v----------------------------+-------------+-------+------+
   | bmx_axi: 16 read IDs x 8 bursts, realignment, write buffer  |
   +--------------------------------+----------------------------+
                                    | AXI4, 256 bits

Contexts and jobs
-----------------

A job gets a 2-bit tag in ring order (the AXI master's job field) and one of
two contexts when the sequencer accepts it. The sequencer accepts a job only
while a context is free, and at most four tags are between acceptance and
completion. On acceptance it broadcasts ``ctx_valid`` with the context, the
tag and the raw descriptor, and every unit stores the fields it needs under
the context. A context is free again when the output unit has read the last
word of its accumulator. Q buffers and accumulators are indexed by context,
so the loads of job j + 1 overlap the compute of job j.

Loop order and flow
-------------------

The walker handles one job at a time in ring order. For each job it reads the
block table entries of the job's pages ahead into a queue of 128 entries,
forms each page address with a pipelined 32 × 32 multiply and its 2^48
check, reads the R rows of Q, and then the K and V rows of the slice in
blocks of 16 positions, K one block ahead of V (K0, K1, V0, K2, V1, and so
on). It issues the last V rows of job j before any read of job j + 1. Only
positions inside the slice are read, so a block holds 1 to 16 rows. Rows that
are contiguous in memory are coalesced into one request of up to 16 beats.

A block's rows go into one slot of the K or V ring. The walker opens the slot
(``kv_open_*``), issues the reads, and announces the block to the score or
value unit once every read has its last beat. Slots are used in order and
returned in order (``kfree_valid``, ``vfree_valid``).

The score unit takes a block and forms the scores of rows 0 to 7 (one pass)
and, when R is above 8, of rows 8 to 15 (a second pass). Each cycle it reads
16 dimensions of one position from the K ring and adds 8 dot products of 16
terms. A pass takes D cycles. The softmax unit collects the 16 scores of each
row of the pass, updates the running maximum and sum, and hands the 8 × 16
probabilities with the correction factors to the value unit. The value unit
reads the V block in dimension slices of 16, one position per cycle, forms
the 8 × 16 block sums of a slice in 16 cycles, and updates 8 accumulator
values per cycle. After the last block of a job the output unit reads the
accumulator row by row, normalizes it and writes it out.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Size
     - Organization
   * - K ring, V ring
     - 32 KiB each
     - 1,024 beats as 512 pairs of beats in two 256 × 256 single-port
       macros side by side and two deep. Writes and reads take alternate
       cycles, a pair at a time, so each side moves one beat per cycle.
   * - Ring slots
     - 4 or 8 per ring
     - A slot holds one block, 16·D·e/32 beats (32 to 256). A job uses
       min(8, 1,024 / slot beats) slots. When the slot size changes between
       jobs, the walker waits until the ring is empty.
   * - Q buffer
     - 8 KiB per context
     - One 1R1W 64 × 256 memory per row lane. Lane i holds rows i and i + 8
       of both contexts, one word per 16 dimensions, so the Q load of one
       context and the reads of the other never meet.
   * - Accumulator
     - 16 KiB per context
     - Word r·32 + floor(d/8) holds dimensions d to d + 7 of row r as FP32.
       Two 256 × 256 single-port macros per context, even and odd words.
   * - Block table queue
     - 128 entries
     - In the walker
   * - Append staging
     - 32 beats
     - Two rows of up to 16 beats in the output unit

Unit interfaces
---------------

Every interface is synchronous. A valid and ready pair transfers when both
are high, and valid is held with its data until ready. A pulse is valid for
one cycle and has no ready.

Sequencer to every unit
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Description
   * - ``ctx_valid``, ``ctx_ctx``, ``ctx_job[1:0]``, ``ctx_desc[1023:0]``
     - Pulse: a job is accepted into context ``ctx_ctx`` with tag
       ``ctx_job``. Units store the descriptor fields they need.
   * - ``poison[3:0]``
     - Level per tag. Units start no new work of a poisoned tag and drop its
       queued work. Work already handed to the AXI master finishes.
   * - ``flush``
     - Pulse once every unit is idle after an error. Units clear their job
       state.
   * - ``write_open[3:0]``
     - Level per tag: the job's writes may start, because the previous job's
       record has come back without error (or there is no earlier job
       inside the engine).
   * - ``*_idle``
     - From each unit: no command, no queued request and no data in flight.

Host and sequencer
~~~~~~~~~~~~~~~~~~

The host interface is the matrix engine's (Microarchitecture, Host and
sequencer) with a 1,024-bit ``job_desc``: ``job_*``, ``done_*``,
``rec_ok``, ``job_abort``, ``seq_idle`` and ``seq_error`` have the same
meaning and timing.

Sequencer, walker and output unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Description
   * - ``walk_valid``, ``walk_ready``, ``walk_ctx``
     - seq to walk
     - Start the reads of the job in this context. Held for a fenced job
       until every earlier job has completed.
   * - ``perr_valid``, ``perr_job``
     - walk to seq
     - Pulse: a page address of the tag passes 2^48 (code 0x16)
   * - ``werr_valid``, ``werr_job``, ``werr_code``, ``werr_resp``
     - out to seq
     - Pulse: a write response of the tag was an error, with the code of the
       write kind (0x18, 0x19, 0x1A)
   * - ``odone_valid``, ``odone_job``
     - out to seq
     - Pulse: every write burst of the tag has been handed to the AXI master.
       The job completes when, in addition, ``wr_pending`` of its tag is low.
   * - ``ctx_free_valid``, ``ctx_free_ctx``
     - out to seq
     - Pulse: the accumulator of the context has been read to the end
   * - ``rdone_*``, ``wr_pending[3:0]``
     - axi to seq
     - Read completions, whose error responses fail the tag with the code of
       their destination, and the write bursts pending per tag

Walker, KV buffer, score and value units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Description
   * - ``kv_open_valid``, ``kv_open_v``, ``kv_open_slot[2:0]``,
       ``kv_open_ctx``, ``kv_open_mask[15:0]``
     - walk to kv
     - Pulse before the first read of a block: slot of the K (``v`` = 0) or
       V ring, its context, and the positions that will be written. The
       others read as zero, and exponent tracking of the slot restarts.
   * - ``rw_valid``, ``rw_dest``, ``rw_addr``, ``rw_data``
     - axi to units
     - Read beats. Destination 1 is the block table queue (walk), 2 the Q
       buffer (qk, address ctx·256 + r·16 + beat), 3 and 4 the K and V rings
       (kv, ring beat address), 5 the append staging (out). A ring beat is
       written within 4 cycles.
   * - ``kblk_valid``, ``kblk_ready``, ``kblk_ctx``, ``kblk_slot``,
       ``kblk_pos0[19:0]``, ``kblk_last``
     - walk to qk
     - A K block is in its slot: first position of the block and whether it
       is the job's last block. Sent at least 4 cycles after the block's last
       read completion.
   * - ``vblk_*``
     - walk to pv
     - The same for a V block
   * - ``qload_valid``, ``qload_ctx``
     - walk to qk
     - Pulse: every Q row of the context is in the Q buffer, at least 4
       cycles after the last completion
   * - ``kfree_valid``, ``vfree_valid``
     - qk, pv to walk
     - Pulse: the oldest K or V slot is free (after the block's last pass)
   * - ``krd_valid``, ``krd_slot``, ``krd_pos[3:0]``, ``krd_chunk[3:0]``
     - qk to kv
     - Read dimensions 16·chunk to 16·chunk + 15 of one position of a K slot
   * - ``krd_sig[255:0]``, ``krd_exp[8:0]``, ``krd_class[31:0]``
     - kv to qk
     - Three cycles after the request: 16 signed 16-bit integers aligned to
       the position's exponent (element i in bits 16i+15:16i), the exponent
       xk as a signed number, and a 2-bit class per element (0 finite, 1
       +inf, 2 −inf, 3 NaN)
   * - ``vrd_valid``, ``vrd_slot``, ``vrd_pos``, ``vrd_chunk``
     - pv to kv
     - Read 16 dimensions of one position of a V slot
   * - ``vrd_sig[255:0]``, ``vrd_exp[143:0]``, ``vrd_class[31:0]``
     - kv to pv
     - Three cycles after the request: 16 integers aligned to the block
       exponent of each dimension, the 16 exponents xv[b,d] (9-bit signed
       each), and the classes

Score, softmax, value and output units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Description
   * - ``sc_valid``, ``sc_ready``, ``sc_ctx``, ``sc_pass``,
       ``sc_pos[3:0]``, ``sc_score[255:0]``, ``sc_class[15:0]``,
       ``sc_visible[7:0]``, ``sc_job_last``
     - qk to softmax
     - The scores s of one position for the 8 rows of the pass (lane i is
       row 8·pass + i), with each row's visibility and score class. Positions
       0 to 15 of each block pass come in order. ``sc_job_last`` marks the
       last pass of the job's last block.
   * - ``p_valid``, ``p_ready``, ``p_ctx``, ``p_pass``,
       ``p_value[2175:0]``, ``p_corr[135:0]``, ``p_active[7:0]``,
       ``p_first[7:0]``, ``p_visible[127:0]``, ``p_zero[127:0]``,
       ``p_job_last``
     - softmax to pv
     - One block pass: p of lane i at position j in bits 17(16i+j)+16 down,
       the correction c of each lane, whether the lane sees a position of
       the block, whether this is its first visible block, and per lane and
       position the visibility and a score of −inf
   * - ``st_valid``, ``st_ready``, ``st_ctx``, ``st_m[511:0]``,
       ``st_l[511:0]``, ``st_seen[15:0]``, ``st_nan[15:0]``
     - softmax to out
     - Once per job after its last block: m, l, seen and NaN of every row.
       The values are the context's live row state, which stays unchanged
       until the context is accepted again, so the output unit takes them
       before it frees the context.
   * - ``accdone_valid``, ``accdone_ready``, ``accdone_ctx``
     - pv to out
     - The context's accumulator holds the job's final values
   * - ``acc_rd_valid``, ``acc_rd_ctx``, ``acc_rd_addr[8:0]``,
       ``acc_rd_data[255:0]``
     - out to pv, pv to out
     - Accumulator reads, data two cycles after the request
   * - ``apd_valid``, ``apd_ready``, ``apd_addr[47:0]``
     - walk to out
     - Cache address of the next appended row, in the order of the append
       source reads (K row, then V row, for each new token)
   * - ``apbuf_free_valid``
     - out to walk
     - Pulse: an append staging row is free again
   * - ``append_done_valid``, ``append_done_job``
     - out to walk
     - Pulse: every append write of the tag has its response
   * - ``wq_*``, ``wd_*``, ``wdone_*``
     - out to and from axi
     - Write headers and beats of every data write, and their responses

Write stream
------------

The output unit issues every data write of the engine, headers and beats, in
job order: a job's append rows, then its O rows in increasing r, then its
statistics. It issues nothing of a job before ``write_open`` of its tag is
high. The walker supplies the cache address of each appended row and reads
the append sources only while ``write_open`` is high and a staging row is
free. A job's writes follow the previous job's record, so the write stream
holds one job at a time.
