Attention engine microarchitecture
==================================

The attention engine is built from eight units of its own around the matrix
engine's AXI4 master, on one clock with one synchronous reset. The host
interface fetches and checks descriptors and hands jobs to the sequencer,
which gives each job a tag and one of two contexts. The page walker issues
every read except the descriptor fetch: the block table, the query rows, the
key and value rows of each block and the append sources. Key and value rows
land in the K and V rings of the KV buffer, and query rows in the score
unit's Q buffer. The score unit forms the scores of 8 rows at a time, the
softmax unit turns them into probabilities and correction factors, and the
value unit adds P·V into the context's accumulator. The output unit scales
the accumulator and writes O, the statistics and the appended rows.

.. code-block:: text

      AXI4-Lite                                                 irq
          |                                                      ^
   +------v------------------------------------------------------+--+
   | bmx_att_host: registers, ring, prefetch, check, records        |
   +------+-------------------------------------------------^-------+
          | job_*                                    done_* |
   +------v-------------------------------------------------+-------+
   | bmx_att_seq: tags, contexts, walker start, write gate, poison  |<----+
   +---+------------------------------------------------------------+     |
       | walk_*   ctx_*, poison, flush, write_open                        |
   +---v---------+ kblk +-----------+ sc +---------+ p +------------+     |
   | bmx_att_walk+----->| bmx_att_qk+--->| softmax +-->| bmx_att_pv |     | odone,
   | table, Q,   | vblk | Q, 8 lanes|    | 8 exp2  |   | MAC, acc   |     | werr,
   | K, V, append+------------------------------------>|            |     | ctx_free
   +---+---------+      +-----^-----+    +----+----+   +--^-------+-+     |
       | rq_*           krd_* |               | st_*      | vrd_* |       |
       |    +-----------------+-----------+   |           |       |       |
       |    | bmx_att_kv: K and V rings   +---|-----------+       |       |
       |    +-----------------^-----------+   |          acc_rd_* |       |
       |                      | rw_*      +---v-------------------v----+  |
       |                      |           | bmx_att_out: factors, O,   |--+
       |                      |           | statistics, appended rows  |
       |                      |           +------------+---------------+
   +---v----------------------+------------------------v-----------+
   | bmx_axi: 16 read IDs x 8 bursts, realignment, write buffer    |
   +-------------------------------+-------------------------------+
                                   | AXI4, 256 bits

Handshakes, pulses and the port timing budget of each unit are those of the
matrix engine (Microarchitecture, Conventions). A valid is held with its
payload until ready, except for the offers that a unit withdraws when their
tag is poisoned (Poison and flush). Every width that crosses a unit boundary
is named in ``bmx_att_defs.vh``, and bit ranges below are those of the
full-size design.

Contexts and jobs
-----------------

A job gets a 2-bit tag in ring order and one of two contexts when the
sequencer accepts it. Acceptance needs a free tag (fewer than four jobs lie
between acceptance and completion) and a free context, and takes the lowest
free context. In the cycle after acceptance the sequencer pulses ``ctx_valid``
with the context, the tag and the registered descriptor, and each unit stores
the fields it needs under the context. The walker and the output unit copy
those fields again when they take the job, because the context may be handed
to a new job while the old one is still being written.

A context holds the job's Q buffer rows and row exponents, its softmax row
state and its accumulator. It is free again on ``ctx_free_valid``, once the
output unit has captured the last accumulator word (normalized mode) or formed
the statistics beats (partial mode). A tag is free again when the host takes
the job's done. Tags and contexts are counted apart because a context is
freed before its job completes, so job j + 1 can load its Q rows and start its
reads while job j writes O and waits for its responses. A K slot is freed at
the last request of the block's last score pass (``kfree_valid``), and a V
slot once the data of the block's last value read has returned
(``vfree_valid``).

Loop order and flow
-------------------

The walker takes one job at a time in ring order. It reads the block table
entries of the job's pages into a queue, forms each page address with its
2^48 check, reads the R rows of Q, and then the K and V rows of the slice in
blocks of 16 positions, K one block ahead of V (K0, K1, V0, K2, V1, and so
on, ending with the last V). Block b holds positions S + 16b to S + 16b + 15
inside [S, S + L) and lies in one page, because S and P are multiples of 16.
Only positions inside the slice are read, so a block holds 1 to 16 rows. Every
read of job j, block-table reads included, is issued before the first read of
job j + 1. Each block goes into the next slot of its ring, and slots are
allocated, announced and freed in order.

The score unit runs one pass over a K block for rows 0 to 7 and, when R is
above 8, a second for rows 8 to 15, reading 16 dimensions of one position per
cycle, so a pass takes D cycles. The softmax unit turns each pass into
8 × 16 probabilities and 8 correction factors. The value unit reads the V
block in dimension slices of 16, one position per cycle, and rewrites 16
accumulator words after each slice. After the job's last pass the output unit
reads the accumulator row by row and writes it out.

Both arithmetic units need ceil(R/8)·D cycles per block and the read port D·e
cycles (16 rows of K and 16 of V of D·e/32 beats each), so the engine is bound
by the port for FP8 caches up to 8 rows and for BF16 up to 16 rows. The scores
of block b + 1 and the values of block b run at the same time, and the
softmax issue of a pass takes 24 cycles, below the 64 cycles of the shortest
pass.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Size
     - Organization
   * - K ring, V ring (kv)
     - 32 KiB each
     - Four ``bmx_ram_sp`` banks of 256 × 256 per ring, 1,024 beats, with an
       8-beat write pool in flip-flops
   * - V exponent tables (kv)
     - 2 × 64 × 256
     - ``bmx_ram_1r1w``, written alike, one word per 32 dimensions of a slot.
       The K exponents are 128 bytes of flip-flops.
   * - Q buffer (qk)
     - 8 KiB per context
     - One ``bmx_ram_1r1w`` of 64 × 256 per row lane, raw BF16
   * - Accumulator (pv)
     - 16 KiB per context
     - Two ``bmx_ram_sp`` of 256 × 256 per context, even and odd words
   * - Block-table queue (walk)
     - 128 entries
     - ``bmx_ram_1r1w`` of 16 × 256, 8 entries per word
   * - Append staging (out)
     - 32 beats
     - ``bmx_ram_1r1w`` of 32 × 256, two rows of up to 16 beats
   * - Write queues (out)
     - 16, 16, 16
     - Beats (288 bits), headers and burst kinds in ``bmx_fifo``, ahead of
       the AXI master's 32-beat write buffer

A position's row is rb = D·e/32 beats, a power of two from 2 to 16, and a
slot holds 16 rows, so a ring has 8 slots, or 4 at rb = 16. Beat b of the row
of position t of slot s is at ring beat address

    a = (16·s + t)·rb + b  (mod 1,024)

which the walker forms as ``rw_addr`` and the KV buffer decodes with the row
size of the ring's latest ``kv_open_*``. Beat a is word floor(a/4) of bank
a mod 4 in the K ring and of bank (a mod 4) XOR (t mod 4) in the V ring. The
score unit reads position-major and the value unit slice-major (one beat
index over positions 0 to 15), so both walk the four banks in turn. A bank is
read at most once in any four consecutive cycles, except at the FP8 V chunk
boundaries, where one bank can be read twice in a row. The mapping is one to
one for every row size, including rb = 2, where t mod 4 shares bit 1 with the
beat address.

Unit interfaces
---------------

Sequencer to every unit
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Description
   * - ``ctx_valid``, ``ctx_ctx``, ``ctx_job[1:0]``, ``ctx_desc[1023:0]``
     - Pulse in the cycle after acceptance: the job with tag ``ctx_job`` has
       context ``ctx_ctx``
   * - ``poison[3:0]``
     - Level per tag. Units start no new work of a poisoned tag and drop its
       queued work. Issued bursts finish, and the AXI master drops the read
       requests and cancels the write bursts of the tag that it holds but has
       not issued (Microarchitecture, Writes: epilogue and host to AXI
       master).
   * - ``flush``
     - Pulse once all units have been idle for five cycles after an error or
       abort. Units clear their job state and queues, not their memories.
   * - ``write_open[3:0]``
     - Level per tag: the tag is the oldest job inside the engine and the host
       owes no good record. It does not look at poison.
   * - ``*_idle``
     - From each unit: no command, no queued request and no data in flight

The host interface and the sequencer talk as in the matrix engine
(Microarchitecture, Host and sequencer) with a 1,024-bit ``job_desc``.

Sequencer, walker and output unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Description
   * - ``walk_valid``, ``walk_ready``, ``walk_ctx``
     - seq to walk
     - Start the reads of the job in this context, in ring order
   * - ``perr_valid``, ``perr_job``
     - walk to seq
     - Pulse: a page address of the tag passes 2^48 (code 0x16)
   * - ``werr_valid``, ``werr_job``, ``werr_code``, ``werr_resp``
     - out to seq
     - Pulse one cycle after the ``wdone_valid`` of an error response, with
       the code of the burst's kind (0x18, 0x19, 0x1A)
   * - ``odone_valid``, ``odone_job``
     - out to seq
     - Pulse: every beat and header of the tag has been accepted by the AXI
       master
   * - ``ctx_free_valid``, ``ctx_free_ctx``
     - out to seq
     - Pulse: the context may be given to a new job
   * - ``rerr_*``, ``wr_pending[3:0]``
     - axi to seq
     - Error beats, which fail the tag with the code of their destination
       two or three cycles after the beat's R handshake, whatever the timing
       of the rest of the burst, and the write bursts pending per tag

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
     - Pulse before the first read of a block: ring, slot, context and the
       positions that will be written. The others read as zero, the slot's
       exponent tracking restarts and the ring takes the context's row size.
   * - ``rw_valid``, ``rw_dest``, ``rw_addr``, ``rw_data``
     - axi to units
     - Read beats. Destination 1 is the table queue (queue word), 2 the Q
       buffer (ctx·256 + r·16 + beat), 3 and 4 the K and V rings (ring beat
       address), 5 the append staging (row·16 + beat). A ring beat is in its
       bank within 4 cycles (``BMX_ATT_KV_COMMIT``).
   * - ``kblk_valid``, ``kblk_ready``, ``kblk_ctx``, ``kblk_slot``,
       ``kblk_pos0[19:0]``, ``kblk_last``
     - walk to qk
     - A K block is in its slot: its first position and whether it is the
       job's last block. Offered at least six cycles after the block's last
       read completion.
   * - ``vblk_*``
     - walk to pv
     - The same for a V block
   * - ``qload_valid``, ``qload_ctx``
     - walk to qk
     - Pulse five cycles after the last Q completion of the context
   * - ``kfree_valid``, ``vfree_valid``
     - qk, pv to walk
     - Pulse: the oldest K or V slot is free
   * - ``krd_valid``, ``krd_slot``, ``krd_pos[3:0]``, ``krd_chunk[3:0]``,
       and ``vrd_*`` alike
     - qk, pv to kv
     - Read dimensions 16·chunk to 16·chunk + 15 of one position of a slot
   * - ``krd_sig[255:0]``, ``krd_exp[8:0]``, ``krd_class[31:0]``,
       ``krd_zero[15:0]``, ``krd_sign[15:0]``
     - kv to qk
     - Three cycles after the request: 16 signed integers aligned to xk
       (element i in bits 16i+15:16i), xk as a signed number, a 2-bit class
       per element (0 finite, 1 +inf, 2 −inf, 3 NaN), and per element whether
       it is ±0 and its sign bit
   * - ``vrd_sig[255:0]``, ``vrd_exp[143:0]``, ``vrd_class[31:0]``
     - kv to pv
     - Three cycles after the request: 16 integers, each aligned to its own
       xv[b,d], the 16 exponents (9 bits each) and the classes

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
     - Scores of one position for the 8 rows of the pass (lane i is row
       8·pass + i), positions 0 to 15 in order. ``sc_job_last`` is high on all
       16 positions of the last pass of the job's last block.
   * - ``p_valid``, ``p_ready``, ``p_ctx``, ``p_pass``,
       ``p_value[2175:0]``, ``p_corr[135:0]``, ``p_active[7:0]``,
       ``p_first[7:0]``, ``p_visible[127:0]``, ``p_zero[127:0]``,
       ``p_job_last``
     - softmax to pv
     - One pass: p of lane i at position j in bits 17(16i+j)+16:17(16i+j),
       the correction c of each lane, whether the lane sees the block and
       whether it is its first visible block, and per lane and position the
       visibility and a score of −inf
   * - ``st_valid``, ``st_ready``, ``st_ctx``, ``st_m[511:0]``,
       ``st_l[511:0]``, ``st_seen[15:0]``, ``st_nan[15:0]``
     - softmax to out
     - Once per job after its last row update, driven from the context's live
       row state, so the output unit takes them before it frees the context
   * - ``accdone_valid``, ``accdone_ready``, ``accdone_ctx``
     - pv to out
     - The context's accumulator holds the job's final values
   * - ``acc_rd_valid``, ``acc_rd_ctx``, ``acc_rd_addr[8:0]``,
       ``acc_rd_pair``, ``acc_rd_data[511:0]``
     - out and pv
     - Accumulator reads, data two cycles after the request. The word at
       the address is in bits 255:0. With ``acc_rd_pair`` (BF16 output) the
       address is even and the odd word follows in bits 511:256.
   * - ``apd_valid``, ``apd_ready``, ``apd_addr[47:0]``
     - walk to out
     - Cache address of the next appended row, in the order of the source
       reads (K row, then V row, for each new token)
   * - ``apbuf_free_valid``, ``append_done_valid``, ``append_done_job``
     - out to walk
     - Pulses: the oldest staging row in use is free, and all append writes
       of the tag have their responses
   * - ``wq_*``, ``wd_*``, ``wdone_*``
     - out and axi
     - Data write headers, beats and responses (Microarchitecture, Writes:
       epilogue and host to AXI master)

Write stream
------------

The output unit issues all data writes of the engine in job order: a job's
appended rows, then its O rows in increasing r, then its statistics. The
appended rows leave while the output stream is idle or waiting for the job's
write gate, and the O rows start once ``write_open`` of the tag is high and
all appended rows of the tag are in the write queues. The walker reads the
append sources only while ``write_open`` is high and a staging row is free.
A job's writes follow the previous job's good record, so the write stream
holds one job at a time, and one AWID keeps the responses in order.

Host interface
--------------

``bmx_att_host`` contains the host core of the matrix engine
(``bmx_host_core``, with its register block, descriptor fetch and completion
path) with ``RING_LO`` = 7, ``DESC_W`` = 1024, ``DESC_BYTES`` = 128 and
``ID_VALUE`` = 0x42410001, and its own validation unit. The descriptor of
prefetch slot s is read as one 128-byte request at destination address s·4.

``bmx_att_host_check`` takes one descriptor at a time, in the cycle after its
read completes, and gives the first matching code of the validation table
(Attention engine interface, Validation) three cycles later, with 0x10 for a
failed read ahead of all rows. Cycle 0 tests fields, alignment and strides and
loads six ``bmx_host_mul`` multipliers with (G − 1) and (T − 1) times the Q, O
and new-row strides and G·T. Cycle 1 merges the products into carry-save pairs
and compares T, S + L and S + T with Lseq, and in cycle 2 six
``bmx_host_extent`` instances test the last byte of each region against 2^48.
The K and V bases and the page stride are checked for alignment only, and
their pages by the walker.

Sequencer
---------

``bmx_att_seq`` keeps head, tail and walk pointers over the four tags, a busy
bit per context and, per tag, valid, walked, odone, fence and context bits and
a three-bit history of ``wr_pending`` (reset to all ones). ``job_ready``,
``walk_valid``, ``walk_ctx`` and ``write_open`` are decoded from registers, so
a context freed in one cycle serves the next cycle's offer.

``walk_valid`` is offered for the tag at the walk pointer while it is valid,
not walked and not poisoned, and while no error or abort is held. A fenced job
is offered only as the head with no good record owed. The count of owed
records rises when a good done is taken and falls on ``rec_ok``, so a job's
writes open at once when the engine is empty and its predecessor's record is
back, and otherwise in the cycle after ``rec_ok``.

The head job completes when its ``odone_valid`` has been seen, it is not
poisoned, no error of it arrives in the current cycle, and its ``wr_pending``
bit is low now and was low in each of the previous three cycles. The done is
registered and offered with code 0. Both ``wdone_valid`` and the fall of
``wr_pending`` follow the B handshake in the same cycle and ``werr_valid``
comes one cycle later, so the history is what keeps a job from completing
ahead of its own write error.

A read error is taken from ``rerr_valid``, one pulse per error beat, and
takes the code of its destination (0x11 to 0x15 for
destinations 1 to 5), a page error 0x16 with an OKAY response and a write
error ``werr_code``. Destination 0 and errors of a tag that is not valid are
ignored. In one cycle the oldest tag wins, and on one tag a read error wins
over a page error, which wins over a write error. An error of an older job
replaces the one held. From the cycle after the error the failed tag and
all later valid tags are poisoned, ``seq_error`` is high, the walker is
offered nothing, and each job the host offers is taken and discarded.

The states RUN, DRAIN, FLUSH and REPORT are those of the matrix engine's
sequencer. Both sequencers use the same tag ring (``bmx_seq_tags``), which
holds the head, tail and count and the valid and walked bits, and the same
error sequence (``bmx_seq_fail``), which holds the failed job, the poison,
the abort, the owed records, the state and the done.
DRAIN lets the earlier jobs complete and waits until all valid
tags are poisoned, nothing is on offer and all units have been idle for five
cycles, and FLUSH then clears all tags, contexts and pointers, so tags restart
at 0. An abort also clears the count of owed records and sends no done.

Page walker
-----------

``bmx_att_walk`` holds the job control, the append bits and the page error
pulse, and connects its stages:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``bmx_att_walk_job``
     - Descriptor fields and job constants
   * - ``bmx_att_walk_table``
     - Block-table reads and queue
   * - ``bmx_att_walk_page``
     - Page address pipeline and its 2^48 check
   * - ``bmx_att_walk_kv``
     - K and V streams, page FIFO, slots and block announcements
   * - ``bmx_att_walk_q``
     - Q row addresses
   * - ``bmx_att_walk_append``
     - Append source reads and cache addresses
   * - ``bmx_att_walk_issue``
     - Request register and its precedence
   * - ``bmx_att_walk_land``
     - Reads outstanding per tag, the commit delay and the Q row count

A job's fields are copied one cycle after its take,
because the sequencer can broadcast a context in the cycle it offers the job.
Six setup cycles follow, with each addition wider than 24 bits split over
two. They form the skip (S mod P)·token stride, the page span
(P − 1)·token stride + D·e − 1, the limit (the larger of the K and V bases
plus the span), block and page counts and the coalescing test (token stride
= D·e), and then all sources start. The table range runs from page
floor(S/P) to floor((E − 1)/P), with E = S + L. With append, E = Lseq and the
range starts at page floor(min(S, Lseq − T)/P), so that the pages of appended
positions before the slice are formed as well. The job ends when all entries
have left the page pipeline and all reads are in the request register.

Each table read asks for up to 8 entries (32 bytes from a 4-byte aligned
address) into the next of 16 queue words while a word is free. A word is
marked filled by its read's completion, which follows its beat, and an error
response leaves it unfilled, so the job waits for its poison. Entries are
taken one per cycle when their word is filled and, for a page of the slice, a
place in the page FIFO is reserved, so the page pipeline does not stall. Its
five stages form the page number times the page stride as two 16 × 32
carry-save products, reduce them to two terms, add the K base, V base and
limit with the low 24 bits resolved, add the high halves, and test limit bits
65:48. A failing page pulses ``perr_valid`` and clears all sources of the
job, which then waits in the walker for its poison. K and V addresses are
kept modulo 2^48, exact for each page that passes.

A two-bit lead counter picks the next element, V when K is two blocks ahead
or has no block left and K otherwise, from registered per-stream flags and
page indices modulo 16 (no stream runs more than eight pages ahead of V). The
page FIFO holds the K and V addresses of up to 8 pages, the first moved on by
the skip, and frees an entry when the V stream opens a block on the next
page. An element is opened when its stream has its page, its ring has a free
slot of the job's size, and it is not held. The open writes the slot's record
(context, first position, last flag, tag, expected reads), pulses
``kv_open_*`` a cycle later and moves the element into a prepared register,
which the emitter takes with the current element's last read. Contiguous rows
(token stride = D·e) are read as ceil(n·D·e/512) reads of up to 16 beats,
other rows as one read each. When a job's slot size differs from the rings',
the walker waits until neither ring holds a used slot and restarts both at
slot 0.

Q, K and V completions pass a four-stage delay (``BMX_ATT_KV_COMMIT``), so
every beat is in its ring or Q buffer when its read is counted. A K or V
completion counts in the slot given by its ring address, whatever its
response. The oldest unannounced block of a ring is announced through a
register once all expected reads have completed and its tag is not poisoned,
at least six cycles after its last completion. Q row r = τ·G + g is read as
2D bytes into Q buffer address ctx·256 + r·16, and ``qload_valid`` pulses
when the delayed Q completions of the context (bit 8 of the address) reach
G·T, unless its job is poisoned.

With append, the positions Lseq − T to Lseq − 1 lie in at most two pages,
whose addresses the append source captures from the page pipeline. The first
row's cache address is its page address plus ((Lseq − T) mod P)·token
stride, and each later row adds the token stride or starts the second page.
Source reads (K row τ, then V row τ) are issued while ``write_open`` of the
tag is high and a staging credit is held, each into the next staging row,
with its cache address into a two-entry FIFO that drives ``apd_*``. A bit per
tag, set when an appending job starts and cleared by ``append_done_valid``,
marks an append not yet answered. From the first block that holds an
appended position, no block of the job is opened until its own bit is clear,
and no K or V block is opened while another tag's bit is set. The V block
ahead of the first held K block waits as well, because the order is fixed.

The bit is set when the walker starts the job, ahead of the job's write gate.
A job ends in the walker once its last read is in the request register, so
that read can still wait for the read port when the next job starts and sets
its bit. This is allowed: the next job's write gate opens only after the
previous job's good record, which follows all of its reads. The bound
checker states the rule in that form. A K or V read of a tag is issued only
while the bits of earlier tags are clear and the write gates of later tags
are shut. ``att_order_held_read`` holds the last read of a job in the
request register while an appending job starts.

A request register, loaded when it is empty, taken or of a poisoned tag,
drives ``rq_*``, with precedence to table reads, append sources, Q rows, and
K and V last. The first three are few, so K and V keep one read per cycle.
``poison`` and ``write_open`` are registered at the inputs, and each output
is a register, masked with the registered poison for ``rq_valid``,
``kblk_valid``, ``vblk_valid`` and ``apd_valid``. The ordering hazards are
closed by counters. A table word is asked for only after it is freed, and
freed only after its completion filled it. A page entry is freed only when
the V stream leaves its page. A slot is reopened only after it is freed,
which follows its announcement and so all of its completions. The skip is
added to the streams' copy of the first page only, so the append source sees
the page address alone.

The Q rows, the request register and the completion side were moved out of
``bmx_att_walk`` into ``bmx_att_walk_q``, ``bmx_att_walk_issue`` and
``bmx_att_walk_land`` with no change of function. The split was proved
equivalent to the single module it replaced with Yosys. Each version is read
with ``read_slang`` (top ``bmx_att_walk``, with ``bmx_ram_1r1w``,
``bmx_host_mul`` and ``bmx_fifo``) and prepared with ``proc``, ``flatten``,
``memory -nomap``, ``memory_map`` and ``opt_clean``. The moved registers of
the split version are renamed to their old names (``u_q.high_reg`` to
``q_high_reg``, for example), and the proof runs ``equiv_make``,
``equiv_struct``, ``equiv_simple -seq 2``, ``equiv_induct -seq 2`` and
``equiv_status -assert``. All 22,472 ``$equiv`` cells are proven. The same
script, with Q rows given precedence over append sources in the request
register, leaves ``q_take`` unproven and fails.

KV buffer
---------

``bmx_att_kv`` holds the two rings (``bmx_att_kv_ring``), the exponent
trackers (``bmx_att_kv_ktrack``, ``bmx_att_kv_vtrack``) and one aligner per
ring (``bmx_att_kv_align``), with the KV format and D per context and the
format and mask per slot. Beats are stored raw and aligned on the way out, so
a block's exponent can still grow while its beats arrive. Every beat is
written whatever its tag, because the slots of a poisoned job are not
announced or reopened before the flush.

A ring beat goes into its bank in its arrival cycle when the bank is not read
in that cycle and has nothing queued. Otherwise it waits in the ring's pool of
8 entries, and its entry index joins the 8-deep queue of its bank. Each bank
that is not read writes the head of its queue. Reads have priority and
``rready`` never falls. A read that matches a pooled beat takes it from the
pool, and a read of the same beat as the previous cycle's read (FP8 K chunks
2j and 2j + 1) takes it from a hold register and leaves the banks free. The
4-cycle commit bound is not proved. It held in the unit's runs with the read
stream interleaved beat by beat over 16 IDs and a read in every cycle, where a
pool held at most 3 beats. Only an interleaving of more than about 8 bursts,
all in step on one bank, can overflow a pool. The checker asserts the bound
and that no pool overflows.

A read takes three cycles. In the request cycle c the ring address is formed
from slot, position and chunk (beat = chunk for BF16, chunk/2 for FP8), and
the bank read, the pool compare and the exponent read start. In c + 1 the beat
comes from the bank, the pool or the hold register, the FP8 half is selected
and the 16 elements are decoded. Each gets a shift count X − e clamped to 0
and 15, and masked positions and infinite or NaN elements are set to 0. In
c + 2 the shift and sign fill the output registers, and ``krd_*`` or
``vrd_*`` is valid in c + 3. The zero flag and sign of each element are
taken from its code before the shift, because a finite nonzero element that
aligns to 0 must still count as nonzero against an infinity. The V port
leaves them out.

A position outside the open mask reads as +0, class finite, with exponent
1 − bias. Every finite element contributes max(E, 1) to its block's exponent,
and zero, infinite and NaN elements contribute 1. For K the beat's largest
exponent is found in three stages and merged into the position's byte, so the
position reads correctly from the fourth cycle after the beat. For V a table
word holds 32 dimensions of a slot, and a beat updates all of it (FP8) or one
half (BF16) by a read in its arrival cycle and a write in the next, with the
last write bypassed to the following read. One copy of the table serves this
read-modify-write and the other the slice reads, so tracking is done two
cycles after the beat without waiting. The slice reads keep the last word
fetched, which a write to that word passes through to and an open of its slot
drops. A word not written since its slot was opened reads as 1 in every byte.
``kv_open_*`` also sets the slot's K bytes to 1, and ``flush`` clears the
masks, flags and kept word. A block is announced at least six cycles after its
last completion, after both trackers are done.

Score unit
----------

``bmx_att_qk`` contains the issue logic (``bmx_att_qk_issue``), the Q buffer
(``bmx_att_qk_qbuf``), 8 dot-product lanes (``bmx_att_qk_lane``) and the
rounding stage (``bmx_att_qk_score``, two ``bmx_att_qk_round`` pipes and two
``bmx_epi_fp_mul``). Each ``bmx_att_qk_round`` is the five-stage FP32
rounding pipeline of the row accumulate units (``bmx_fp32_round``) at a width
of 40 bits, with its flush and INT32 pass-through tied low.

Lane i of the Q buffer holds rows i and i + 8 of both contexts, word
32·ctx + 16·floor(r/8) + beat holding dimensions 16·beat to 16·beat + 15 of
row r. Beats are written raw and xq[r] is tracked as they arrive, complete
four cycles after the row's last beat and ahead of ``qload_valid``, because
converting at load time would need the row exponent before the row is
written. ``ctx_valid`` restarts the context's row exponents. On read each lane
aligns its 16 elements with the K ring's aligner and keeps the exact zero and
sign of each element. Rows at or past R read as zero.

After ``ctx_valid`` the unit counts out τ = floor(r/G) for the 16 rows of the
context, one per cycle, so a block can start once 16 cycles have passed and
``qload`` has arrived. Row r takes part when τ(r) < T, and a block has two
passes when τ(8) < T. The next block waits in a one-entry holding register and
starts in the cycle after the current one's last request. A pass requests
positions 0 to 15, each as chunks 0 to D/16 − 1 on consecutive cycles, from
one register that drives ``krd_*`` and the Q buffer read. ``kfree_valid`` is
registered from the decision of the block's last request, so it is high with
that request. A block of a poisoned job is dropped at intake or in mid-pass
and frees its slot, so every block taken gives exactly one ``kfree_valid``.
Three cycles after a position's last chunk its record (job, context, pass,
position, last pass and the 8 visibility bits from t < S + L and
t ≤ Lseq − T + τ) enters a 4-entry queue to meet its dot products.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - c
     - ``krd_*`` and Q buffer read, row exponents of the pass
   * - c + 1, c + 2
     - Q decode and alignment, as the K ring does
   * - c + 3
     - 128 products of 16 × 16 bits and the special products
   * - c + 4 to c + 7
     - Adder tree, one level per stage, 35-bit chunk sum
   * - c + 8 to c + 10
     - Accumulation in two 20-bit halves, the held carry resolved, and the
       8 dot products with xk and the record into the feeder
   * - c + 11 to c + 23
     - Two lanes per cycle through s1 = RNE32(dot · 2^(xq + xk − 28)) in 5
       stages and s = RNE32(s1 · scale) in 4
   * - c + 24, c + 25
     - Scores assembled into the output queue, then ``sc_valid``

At D = 64 a position ends every 4 cycles and the feeder takes 4, so two
rounding pipes cover all D. The last chunk of a position takes one of 8
credits, returned when its scores leave on ``sc_*`` or are dropped. With an
8-entry output queue the queue cannot overflow and the lanes do not stop, and a
request without a credit waits before its last chunk. Scores of a poisoned job
are dropped at the queue's input and those already queued are handed over,
so ``sc_valid`` is never withdrawn.

Each lane flags per dimension NaN (a NaN element, or an infinity against a
zero) and infinite products of each sign. A NaN or both infinities give a NaN
s1, one infinity gives that infinity, and the scale multiply follows
IEEE 754. ``sc_class`` is the class of the final score, so overflow in
rounding sets it too. Whether an element is zero and the sign of an infinite
product come from the zero and sign flags of ``krd_*`` and of the Q buffer,
never from the aligned integers, which are 0 for a tiny element of either
sign.

Softmax unit
------------

``bmx_att_softmax`` keeps the job tag of each context and the statistics FIFO
and connects four stages: the collection buffer (``bmx_att_softmax_collect``),
the row state (``bmx_att_softmax_rows``), the pass buffer with the exp2 lanes
(``bmx_att_softmax_issue``) and the output buffer with the sum pipeline
(``bmx_att_softmax_gather``). The unit uses no descriptor field. A pass moves
through three buffers of flip-flops, so the next pass is collected while the
current one is computed and the previous one waits for the value unit. The
collection buffer takes one position per ``sc_*`` transfer (``sc_ready`` while
it holds fewer than 16), with score, visibility and −inf flags, and per lane
the block maximum and the active, finite and NaN flags. The pass buffer takes
a full collection when free and holds it, with m', the old m and the first and
correction-kill flags of each lane, until its last exp2 issue. The output
buffer collects 8 × 16 probabilities and 8 corrections and is freed by the
``p_*`` transfer.

Each context keeps, for rows 0 to 15, m (−inf), l (+0), seen, nan and
ninf_only, cleared when ``ctx_valid`` names it. A score counts as infinite or
NaN by its class or its bits, and the block maximum is taken over visible
finite scores in a total order with −0 below +0. The job end is taken from a
pass's first position. When a pass moves on, each lane with a visible position
forms m' = max(m, bmax) and updates seen, nan and ninf_only, and its
correction is killed (c = 0) unless the row was seen before with a finite m.

Eight exp2 lanes take one row each, computing EXP2(m', m) and then EXP2(m', s)
of the 16 positions, 17 items per row. Lane k starts k cycles after lane 0, so
a pass is issued in 24 cycles and no two lanes finish a row in the same cycle.
An item whose score is not visible and finite, or a killed correction, is
computed and forced to 0. Stages 1 to 7 form d = RNE32(m' − x) in
``bmx_racc_fp_add``, stage 8 shifts d into δ with a zero flag for d ≥ 20,
stages 9 and 10 read E[i] and the slope and multiply, and stages 11 and 12
shift and round, so a result lands 13 cycles after issue. An issue starts only
when the output buffer is empty or taken in that cycle, because the lanes
cannot stop. At a row's last item its lane sends (l, c, psum) to one shared
sum pipeline, which writes l' = RNE32(RNE32(l · c/2^16) + psum/2^16) 13 cycles
later, or psum/2^16 for a row not seen before. Two updates of one row are at
least 24 cycles apart, so a request always reads the previous update, as the
checker asserts. ``p_valid`` rises when lane 7's last item has landed, 42
cycles after the pass's last score.

Finished jobs enter a two-entry FIFO of contexts in job order. Its head is
offered on ``st_*``, driven from the live row state, with ``st_nan`` the OR of
nan and ninf_only. The m and l of a NaN or unseen row are replaced by the
output unit. The state stays valid because the context is cleared only when
accepted again, after ``ctx_free_valid``, which the output unit sends after
``st_ready``.

The split into the four stage modules has not been proved equivalent to the
unsplit unit. Both were flattened in Yosys with their memories mapped to
flip-flops, the wires of the split design were renamed to drop their instance
prefix, and the two were compared with ``equiv_make`` (leaving unmatched the
buses ``x_m_old``, ``x_m_new``, ``e_tag`` and ``e_value``, which are arrays in
one design and packed in the other), ``equiv_simple`` and ``equiv_induct``.
``equiv_simple`` proved 36,737 of the 38,273 ``$equiv`` cells. The 1,536
left are the words of ``m_reg`` and of the pass buffer's copies of m and m',
most likely because the memory passes grouped the words of ``m_reg``
differently in the two designs. ``equiv_induct`` on them was stopped without
a result, so the proof is undecided and the split rests on the attention
regression in simulation.

Value unit
----------

``bmx_att_pv`` holds the pass control, ``bmx_att_pv_mac`` the 8 × 16 cells and
``bmx_att_pv_acc`` the rounding and the accumulator. Per context it keeps the
tag, whether R is above 8 and D/16. V blocks wait in two entries (in use and
next, ``vblk_ready`` while next is free), a pass's probabilities in one
register (``p_ready`` while empty or in the cycle of its last request), and
the pass headers (context, pass, job end, corrections, first and active
flags) in two entries used in turn.

A pass of D/16 slices issues 16 ring reads per slice, one position per cycle,
with no gap. Every slice starts in the same cycle parity. A pass from idle
waits for the even phase, and a pass whose P arrives in the cycle of the
previous pass's last request, with its V block in use or queued, starts in
the next cycle, so passes follow without a bubble. Each request carries the P
column of its position through four registers to the MAC input, where it
meets the V data, and ``vfree_valid`` follows the block's last read there.
The cells form 128 products of a 17-bit p and a 16-bit v and 38-bit sums over
the slice. Their flags follow rule 4 of the special values over the visible
positions, with a p of 0 from underflow counted as positive. At position 15
the sums, flags and the 16 exponents xv[b,d] go to a hold buffer, which the
slice's window reads for 16 cycles, word k holding row lane floor(k/2) and
dimensions 8·(k mod 2) to 8·(k mod 2) + 7 of the slice.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work on window word k
   * - W
     - Read of the old word, unless the lane is inactive or this is its first
       visible block, converter operands, c/2^16 in FP32
   * - W + 1 to W + 6
     - bsum = RNE32(pv · 2^(xv − 30)) in ``bmx_racc_convert``, as an E4M3
       group sum with two scales whose sum is xv + 242, neither reaching 255.
       Alongside, the old word with 1.0 in place of c for an infinite value,
       and RNE32(acc · c/2^16) in ``bmx_epi_fp_mul``.
   * - W + 7 to W + 14
     - The product, or −0 for a first visible block, plus bsum in
       ``bmx_racc_fp_add``
   * - W + 15
     - Write of the new word, none for an inactive lane

Accumulator word r·32 + floor(d/8) is address floor(word/2) of the context's
even or odd macro. Every window starts in the same parity and the write
follows the read by 15 cycles, so in any cycle one macro of the context is
only read and the other only written, and the read-modify-write does not
stall. A word is read again one or two passes later, at least 64 cycles
against 15 from read to write, and a header entry is reused at least 64
cycles after its pass's last request against 23 cycles to the end of its
window. The output unit reads a context only after its ``accdone``, and that
context takes a new job only after ``ctx_free_valid``. When the last word of
the job's last pass is written the context enters a two-entry FIFO whose head
is offered on ``accdone_*``.

Output unit
-----------

``bmx_att_out`` holds the context store, job sequence and accumulator reads,
with the row factors in ``bmx_att_out_factor`` and ``bmx_att_out_rcp``, row
addresses in ``bmx_att_out_addr``, the eight FP32 multipliers in
``bmx_att_out_lanes``, bursts and queues in ``bmx_att_out_write`` and the
staging rows in ``bmx_att_out_append``. The store keeps the output fields of
each context, bases and strides in beats, live until its ``ctx_free_valid``,
which tells apart two entries with one tag.

The factor engine takes ``st_*`` and walks the job's rows from the held port.
An unseen row gets +0 and its words are blanked, a NaN row 0x7FC00000, a
partial row the V scale and a normalized row RNE32(V scale · RCP(l)), with an
unseen row ahead of a NaN row. Normalized rows go to the two cores in turn,
and each core keeps a row, tag and V scale of its own, because it can still work
for the previous job. A core forms all products of the two Newton steps on
one 33 × 12 multiplier from 12-bit chunks, and the last one as
y2 = y1 + floor(y1·(u2 − 2^32)/2^32) with a 16-bit operand, exact because
u2 − 2^32 lies in [0, 0xFE01] for all mantissas. It returns 19 cycles after
it starts, and the V scale multiply adds 4. A row is dispatched only when its
entry in the 16-entry factor store is neither valid nor busy. ``st_ready`` is
pulsed once the last row is dispatched (normalized) or the statistics beats
are formed (partial).

.. list-table::
   :header-rows: 1

   * - State
     - Leaves when
   * - ``J_IDLE``
     - ``accdone`` is taken (``accdone_ready`` is high here only)
   * - ``J_WAIT``
     - ``write_open`` of the tag is high and all appended rows of the tag
       are in the write queues
   * - ``J_ROWS``
     - the last word of the last row is read
   * - ``J_TAIL``
     - the last read's data is captured, with ``ctx_free`` in normalized mode
   * - ``J_STATS``
     - the last statistics beat is formed, with ``st_ready`` and ``ctx_free``
   * - ``J_FINISH``
     - all beats and headers have been accepted, with ``odone``
   * - ``J_DROP``
     - the job is poisoned and nothing of it is in flight

In ``J_ROWS`` the unit reads one beat per cycle while credit allows, for r
from 0 to R − 1. With FP32 output a beat is word r·32 + w, for w from 0 to
D/8 − 1. With BF16 output it is the pair of words r·32 + w and r·32 + w + 1
for even w, read from both macros of the context in one access
(``acc_rd_pair``). A row's first beat also
needs the row's factor entry with the job's tag, the row address and room in
the 4-entry segment queue. The request leaves a register a cycle after the
issue decision, the data is captured in cycle 3, blanked or scaled in cycle 4,
and the products are packed and committed to the write stage in cycle 8.
Sixteen FP32 multipliers serve a BF16 pair and the lower eight an FP32 word.
With BF16 output each product is rounded to nearest even (0x7FC0 for NaN).
Row addresses add the head stride per row and the token stride every G
rows, 32 bits at a time with the carry into the upper 11 beat-address bits a
cycle later. In ``J_STATS``, once all O beats are committed, ceil(R/4) beats
carry (m, l) of four rows each, (−inf, +0) for an unseen row and two NaNs for
a NaN row, with strobes for rows below R only.

The write stage takes one committed beat per cycle from O rows, statistics or
appended rows and closes the open burst on the segment's last beat, the
sixteenth beat or the last beat before a 4 KB boundary. A header enters the
16-entry header queue in the cycle its last beat enters the 16-entry beat
queue. Flow control is by credit, because the stream cannot stall once a read
is issued. A beat is issued only if the beat queue level plus the beats in
flight plus one is at most 16, and the header queue level plus the beats in
flight plus the open burst plus one is at most 16. The read and multiply
pipeline holds up to 8 beats, so queues of 16 let the stream run at one beat
per cycle. The kind
of each header accepted without ``wq_drop`` enters a 16-entry queue, which
covers the 8 headers the master buffers and its 8 outstanding bursts. Each
``wdone_valid`` pops a kind, and an error pulses ``werr_valid`` a cycle later.

Beats of destination 5 are written to staging at ``rw_addr`` bits 4:0 and
counted per staging row. ``apd_*`` enters a two-entry queue with the tag of
the job whose ``write_open`` is high, and the n-th ``apd`` belongs to the
n-th filled row. A row leaves once all its beats have arrived and the stream
is in ``J_IDLE`` or ``J_WAIT``, under the same credit, and
``apbuf_free_valid`` pulses the cycle after its last beat is read. The unit
counts the job's 2T rows and its append bursts queued and answered, and
pulses ``append_done_valid`` when all rows are handed over and all bursts
answered.

Poison and flush
----------------

The rules below cross unit boundaries, and each receiver relies on its sender
keeping them.

.. list-table::
   :header-rows: 1

   * - Rule
     - Units
     - Reason
   * - ``rq_valid``, ``kblk_valid``, ``vblk_valid`` and ``apd_valid`` are
       withdrawn when their tag is poisoned, as are ``p_valid``,
       ``st_valid`` and ``accdone_valid``, and ``walk_valid`` when an error
       is held
     - walk, softmax, pv, seq
     - Receivers do not rely on such an offer being held. ``sc_valid`` is
       not withdrawn, and the softmax unit drops such scores itself.
   * - No ``qload_valid`` for a poisoned job
     - walk, qk
     - No pass of the context starts, and its blocks are dropped without one
   * - ``kfree_valid`` for every dropped K block, none for a dropped V block
     - qk, pv, walk
     - The walker frees K slots in order as blocks leave the score unit, and
       the flush resets both rings with any V slots left unfreed
   * - ``sc_job_last`` on all 16 positions of the job's last pass
     - qk, softmax
     - The softmax unit takes the job end from a pass's first position
   * - A completion waits three cycles after ``wr_pending`` falls
     - seq, out
     - ``werr_valid`` comes one cycle after ``wdone_valid`` and must fail the
       job before its good done
   * - Beats of a poisoned job land in its own table words, Q rows and slots
     - axi, walk, kv, qk
     - None of them is reused before the flush, which waits for ``axi_idle``
   * - The append table range starts at page floor(min(S, Lseq − T)/P)
     - walk, out
     - The pages of appended rows before the slice are formed as well

A poisoned job under the walker is dropped, and its opened slots stay
allocated and unannounced until the flush. The score unit stops a poisoned
pass at once and drops its scores at the output queue. The softmax and value
units drop queued work of the tag and run a started pass to its end, because
exp2 lanes and issued ring requests cannot be recalled, and a poisoned job's
accumulator writes go to its own context, which is never read. The output unit
commits no beat of a poisoned tag, sends the committed beats of an open burst
under a drop header, issues no further read, and sends no ``odone``, ``ctx_free`` or ``append_done`` for the job. A queued
header of a poisoned job carries ``wq_drop`` from the cycle after the poison
bit rises, and a header that the AXI master accepted without it is cancelled
there and answered with OKAY.

Latency budget
--------------

The latency target (Attention engine interface, Targets) is one job of
L = 64, R = 8, D = 128, E4M3 and BF16 output with 200-cycle reads and 50-cycle
write responses, timed from the RING_TAIL write (cycle 0) to ``irq``, taken
here with pages of 16 positions. The estimate was made before the units were
joined, from the latencies each unit states and from the matrix engine's
measured host and AXI timing. The measured cycles come from ``att_latency``
(``make test``, seed 45) with the unit ports traced, once on the design that
took 1,971 cycles and once on the design as it stands.

.. list-table::
   :header-rows: 1

   * - Event
     - Estimate
     - Measured at 1,971
     - Measured now
   * - Descriptor read complete
     - 212
     - 212
     - 212
   * - Job taken by the walker
     -
     - 217
     - 217
   * - Block table entry back
     -
     - 433
     - 433
   * - First K beat
     - 449 (first K read on AR)
     - 653
     - 653
   * - First K block announced (``kblk``)
     -
     - 956
     - 956
   * - Last K beat, last V beat
     -
     - 1,141, 1,164
     - 1,141, 1,164
   * - Last K block announced
     - 1,041
     - 1,214
     - 1,214
   * - Last score (``sc_*``)
     - 1,196
     - 1,495
     - 1,495
   * - Last softmax output (``p_*``)
     - 1,250
     - 1,549
     - 1,537
   * - Last value read (``vrd_*``)
     -
     - 1,678
     - 1,666
   * - ``accdone``
     - 1,417
     - 1,715
     - 1,703
   * - First O beat on W
     -
     - 1,745
     - 1,725
   * - Last O beat committed (``wd_*``)
     - 1,555
     - 1,853
     - 1,777
   * - Last O beat on W
     -
     - 1,860
     - 1,790
   * - Last write response
     - 1,616
     - 1,911
     - 1,841
   * - Completion record on AW
     -
     - 1,918
     - 1,848
   * - ``irq``
     - 1,677
     - 1,971
     - 1,901

The estimate missed the front of the job. The walker issues the 32 K and V
reads of 16 beats between cycles 449 and 486, and the read port then carries
one beat per cycle from 653 to 1,164. Because the responses of the reads are
interleaved over their IDs, the first K block completes only at cycle 950 and
is announced at 956, 303 cycles after its first beat. From then on the score
unit runs without a gap (requests from 959 to 1,470, 128 cycles a block), so
the last K block waits 129 cycles for it, and the value unit follows one pass
behind, also without a gap (1,155 to 1,666).

From the last score the back end took 476 cycles and now takes 406. Two
changes made the difference. The output unit reads both words of a BF16 beat
in one access and has 16-entry write queues, so O leaves at one beat per
cycle (58 cycles). The softmax unit has one exp2 lane per row, which issues a
pass in 24 cycles instead of 37 (12 cycles). What is left after the last
score is the softmax pass (42 cycles), the last value pass, which reads one
V position per cycle (129), its last accumulator window (37), the read-out of
64 beats and its pipeline (87 to the last O beat on W), and the write
response, the completion and the record's response (111), which none of the
back-end units control. The target is therefore not met, by 101 cycles.
