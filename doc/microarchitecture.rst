Microarchitecture
=================

The engine is built from eight units around one 450 MHz clock. The host
interface fetches and checks descriptors and hands valid jobs to the sequencer.
The sequencer cuts each job into blocks, K panels and tiles, and sends commands
to the address generators (loads and stores), the scratchpad feeders (compute)
and the row accumulate units (drain). The AXI4 master moves every byte between
memory and the engine. The scratchpad feeds the MAC array, whose group sums go
to the row accumulate units, which drain finished tiles through the epilogue
back to the AXI4 master.

This page fixes the signals between units and the timing relations that the
units rely on. Unit internals are described in the source.

Conventions
-----------

Every ``*_valid``/``*_ready`` pair is a handshake that transfers when both are
high. A valid never depends combinationally on its ready, and the payload is
held while valid is high and ready is low. Signals named as pulses are high for
one cycle per event. All units share ``clk`` and the synchronous active-low
``rst_n``.

The hold rule has one exception. A command or request of a tag that has just
been poisoned may be withdrawn before its handshake (``rq_valid``,
``seg_valid``, ``done_valid`` on an abort), a burst header of such a tag may
change into a drop (``wq_drop``), and ``job_valid`` is withdrawn when an abort
starts. Receivers never rely on such an offer being held.

Bit ranges in the tables below are those of the full-size design. Every
width that crosses a unit boundary is named once in ``bmx_defs.vh`` and used
by name on both sides of the port, for example ``BMX_BLOCK_W`` for block
shapes, ``BMX_KP_W`` for panel depths, ``BMX_VALID_W`` for valid row, column
and K step counts and ``BMX_BYTES_W`` for request lengths.

Each unit is timed on its own against a port budget. Logic outside the unit
may use half the clock period (1,111 ps) on the far side of every port, so the
unit itself has the other half between a port and its own registers. A path
from one unit to another therefore fits one period when both units meet the
budget. A combinational path from an input port to an output port has no time
left, and is registered in one of the two units. The reset input is given
222 ps (10% of the period) outside the unit instead, because it comes straight
from the SoC's reset synchronizer flop and gates the port valids and readies
within the cycle. The minimum delay of every input and output is 0 ps.

Every port delay is taken from the clock pin of one of the unit's own flops,
which stands for the flops of the neighbouring unit. A path from one unit to
another is then timed like a path between two flops, and holds by the
launching flop's clock-to-output against the capturing flop's hold time. This
needs a top-level clock tree with equal insertion delay at the flops of
neighbouring units. Skew between them is not covered by the budget.

Jobs inside the engine carry a two-bit tag. The sequencer gives each accepted
job the next tag in turn and reuses a tag only after that job has completed or
has been discarded, so at most four jobs are inside the engine.

Job context, poison and flush
-----------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - Description
   * - ``ctx_valid``
     - seq
     - Pulse: a job has been accepted. Units store the descriptor fields they
       need under ``ctx_job``.
   * - ``ctx_job[1:0]``, ``ctx_desc[511:0]``
     - seq
     - Tag and raw descriptor (word w in bits 32w+31:32w)
   * - ``poison[3:0]``
     - seq
     - Level, one bit per tag. Units start no new work for a poisoned tag and
       drop queued work of that tag. Issued bursts finish, and the AXI master
       drops the read requests and cancels the write bursts of the tag that
       it holds but has not issued. The master takes the level through a
       register, so it can still present one burst of the tag in the cycle
       after the bit rises, and that burst finishes like any other.
   * - ``flush``
     - seq
     - Pulse once every unit reports idle after an error. Units clear their
       queues and job state (memories keep their contents).
   * - ``*_idle``
     - each unit
     - Level: the unit holds no command, no queued request and no data in
       flight.

Host and sequencer
------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Description
   * - ``job_valid``, ``job_ready``
     - host to seq
     - A checked descriptor in ring order
   * - ``job_desc[511:0]``, ``job_index[15:0]``
     - host to seq
     - Descriptor and its ring index
   * - ``done_valid``, ``done_ready``
     - seq to host
     - A job has finished, in ring order, after its last write response
   * - ``done_code[7:0]``, ``done_resp[1:0]``
     - seq to host
     - 0 for success, otherwise the error code and the AXI response. After an
       error done the sequencer holds no job, every later accepted job has
       been discarded and every unit is idle.
   * - ``rec_ok``
     - host to seq
     - Pulse: a good completion record has its OKAY response. It opens the C
       gate of the next job and counts toward the fence.
   * - ``job_abort``
     - host to seq
     - Pulse: discard every accepted job (completion record write error).
       The sequencer poisons all tags, waits for idle, flushes, and sends no
       done for them.
   * - ``seq_idle``
     - seq to host
     - No job inside the engine and every unit idle
   * - ``seq_error``
     - seq to host
     - Level: an error or an abort is being handled. It rises in the cycle
       after ``rerr_valid`` or the ``wdone_valid`` of an error response (or
       ``job_abort``) and falls once the error done has been taken (or the
       abort's flush is over).

The host validates a descriptor before handing it over. A malformed
descriptor, or one whose read failed, is never handed over. The host waits for
the done of every earlier job and then handles the error itself.

Once the sequencer has left its run state after an error, and until its error
done has been taken, it holds ``job_ready`` high and accepts no job, so every
job offered in that time is discarded. The host keeps offering jobs until it
takes the error done, including in the cycle in which it takes it, because
``job_valid`` does not depend on ``done_valid`` or ``done_code``. A discarded
job leaves the host's prefetch slots and is fetched again after the resume,
which restarts at RING_HEAD.

The slots that discarded jobs leave are not filled again before the halt.
The host issues no descriptor read while ``seq_error`` is high, which it
takes through a register, so a read can still be issued in the cycle of the
error report and the cycle after, before the first job is discarded. A read
already on offer stays on offer until it is accepted, and its data is stored
as usual, so ``axi_idle`` rises once it returns. The ``rerr_valid`` of a
descriptor read and a failed check stop fetching inside the host from the next
cycle, and a completion record write error stops it through the host's abort
states. At most eight entries past RING_HEAD are therefore read at any time,
and the error done waits only for reads already issued, whatever software
writes to RING_TAIL meanwhile.

Loads: sequencer to address generator
-------------------------------------

The sequencer sends one load command per operand and panel.

.. list-table::
   :header-rows: 1

   * - Signal
     - Description
   * - ``ld_valid``, ``ld_ready``
     - Handshake
   * - ``ld_job[1:0]``
     - Tag
   * - ``ld_kind[1:0]``
     - 0 A panel, 1 B panel, 2 A scales, 3 B scales
   * - ``ld_half``
     - Scratchpad half to fill
   * - ``ld_tm0[10:0]``, ``ld_tn0[10:0]``
     - First tile row and tile column of the block (element index / 32)
   * - ``ld_bm[4:0]``, ``ld_bn[4:0]``
     - Tiles of the block in M and N after the edge cut (1 to 16)
   * - ``ld_k0[15:0]``, ``ld_kv[8:0]``
     - First K element of the panel and the number of K elements in it (1 to
       256, a multiple of 32 except in the last panel)
   * - ``ld_pitch[4:0]``
     - Scratchpad words per panel row (see Placement)
   * - ``ld_base[7:0]``
     - First word of this operand's region in each bank of the half

The address generator answers with ``ld_issued`` (pulse), ``ld_issued_half``,
``ld_issued_kind[1:0]`` and ``ld_issued_count[10:0]``, the number of read
requests that the command produced, once every one of them has been handed to
the AXI port. The sequencer counts ``rdone`` pulses of the matching destination
and half, and the panel is loaded when both agree.

The two walkers of the address generator report ``ld_issued`` in either order,
and the A side can finish after the B side (a 4 × 1 block with a long A stride
sends 128 single-row A requests against 16 runs of B). The sequencer marks a
half loaded only once the ``ld_issued`` of every kind that the half loads (two,
or four with MX scales) has arrived and the ``rdone`` count of each kind equals
its own report.

Placement
~~~~~~~~~

A panel row is a memory row of the operand as stored: an A row (natural A), a
row of the transposed form (transposed A or natural B), or a B column (the rows
of transposed B). Row r of a panel, counted from 0 within the panel, is placed
in bank (r + offset) mod 8 of its half, with offset 0 for A and 4 for B, and
word w of that row is at address base + floor(r/8)·pitch + w. The pitch is the
number of 32-byte words of the row as loaded:

.. list-table::
   :header-rows: 1

   * - Operand
     - Panel rows
     - Pitch (words)
   * - natural A
     - bm·32 (rows at or beyond M are not loaded)
     - ceil(kv·bits / 256)
   * - transposed A
     - kv
     - ceil(bm·32·bits / 256)
   * - natural B
     - kv
     - ceil(bn·32·bits / 256)
   * - transposed B
     - bn·32 (rows at or beyond N are not loaded)
     - ceil(kv·bits / 256)

Here bits is 8, or 4 for MXFP4. The A region starts at word 0 and the B region
at the A words per bank that the Kp table gives for the block shape, so the two
never overlap for any panel of the block. Only the bytes of valid elements are
read. The rest of a word keeps old contents and is masked by the feeder.

MX scales go to one scale RAM per half and operand, 128 words of 32 bytes
(4 KiB, enough for 8 groups of a 16-tile block). The scales of group g (0 to 7
within the panel) and tile t of the block are word half·128 + g·16 + t, byte r
holding row (or column) 32t + r. One request per group reads the block's
contiguous run of scales with a pitch of 0.

Read requests: address generator and host to AXI master
-------------------------------------------------------

The address generator and the host each have a request port of this form
(``rq_*`` and ``dq_*``). A request is a run of bytes in memory delivered as
realigned 32-byte words: word n holds the request's bytes 32n to 32n+31.

.. list-table::
   :header-rows: 1

   * - Signal
     - Description
   * - ``rq_valid``, ``rq_ready``
     - Handshake
   * - ``rq_addr[47:0]``, ``rq_bytes[12:0]``
     - First byte and length (1 to 4096)
   * - ``rq_job[1:0]``, ``rq_dest[2:0]``
     - Tag and destination (``BMX_DEST_*``)
   * - ``rq_dest_addr[11:0]``
     - Destination of word 0. For the scratchpad this is {half, bank[2:0],
       word[7:0]}. For other destinations it is a word index.
   * - ``rq_pitch[4:0]``, ``rq_wrap_bank[2:0]``
     - Cursor. With a pitch of 0 word n goes to dest_addr + n. Otherwise the
       request covers whole panel rows of ``pitch`` words. The word address
       steps by one inside a row. At the end of a row the bank steps by one
       (mod 8) and the word address returns to the row base, and when the new
       bank equals ``rq_wrap_bank`` the row base first increases by ``pitch``.

When both ports offer a request, the AXI master takes them in turn, so a
waiting descriptor read lets at most one address generator request pass.

A request with a pitch covers several rows only when the rows are contiguous in
memory and each is exactly ``pitch`` words long. Every burst of one request
uses one read ID, so a row split at 4 KiB keeps one realignment carry.

The address generator walks a panel with two walkers, one for the A side (A
panel and A scales) and one for the B side (B panel and B scales), which take
turns on the request port. The B panel's first request therefore follows the A
panel's by a cycle. Each walker issues one request per cycle, either one panel
row or, when the rows are contiguous, as many whole rows as fit in 16 beats
without crossing a 4 KiB boundary. A row that does not fit in that room by
itself (longer than 16 beats, or across a 4 KiB boundary) goes out alone, and
the AXI master splits it on one read ID.

The two ports share one request queue, alternating when both have a request.
Each port has a one-request hold register, and its ready is high whenever that
register is empty, so ``rq_ready`` and ``dq_ready`` never depend on a valid. A
request that loses the queue to the other port waits in the hold register, and
a lone request enters the queue in the cycle it arrives.

Read data and completions: AXI master to units
----------------------------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Description
   * - ``rw_valid``
     - One realigned word, at most one per cycle, never back-pressured
   * - ``rw_dest[2:0]``, ``rw_addr[11:0]``, ``rw_job[1:0]``
     - Destination, destination address from the cursor, tag
   * - ``rw_data[255:0]``
     - Data. Bytes past the end of the request are undefined.
   * - ``rdone_valid``
     - Pulse: every word of a request has been delivered (in the same cycle as
       its last word or later)
   * - ``rdone_dest[2:0]``, ``rdone_addr[11:0]``, ``rdone_job[1:0]``
     - The request's destination, first destination address and tag
   * - ``rdone_resp[1:0]``
     - OKAY, or the first error response of any beat of the request
   * - ``rerr_valid``
     - Pulse: a beat with SLVERR or DECERR has passed the capture stage, one
       pulse per error beat, two or three cycles after its R handshake
   * - ``rerr_dest[2:0]``, ``rerr_job[1:0]``, ``rerr_resp[1:0]``
     - Destination and tag of the beat's request, and the beat's response

Words of a request to the scratchpad arrive in request order. Requests on
different IDs interleave word by word.

The sequencer and the host act on read errors from ``rerr_valid`` and use
``rdone`` only to count completions, because the slave may hold back the rest
of a failing burst for any time. A beat of a request cut short by poison is not
reported.

A beat reaches ``rw_valid`` three cycles after its R handshake, through the
capture, realignment and byte shift stages. In the capture stage every read ID
evaluates its own head and cursor step in parallel, and only the results pass
the 16:1 ID muxes, so the cursor step never follows the muxes.

Writes: epilogue and host to AXI master
---------------------------------------

The epilogue hands each beat of C to the AXI master as soon as the beat and
every beat before it are packed, and gives the burst header once it has taken
the burst's last beat. The header can therefore reach the master before, with
or after its beats. Beats and headers come in the same order, and a header
claims the next ``wq_len`` + 1 beats that no earlier header has claimed. The
AXI master's write buffer is the only point where a burst waits for all of its
beats. The master issues a data address only when every beat of the burst is
in the buffer (the last one may enter in the cycle of the issue, and the
address leaves a cycle later), so W data never waits on the epilogue and an
issued burst can always finish.

.. list-table::
   :header-rows: 1

   * - Signal
     - Description
   * - ``wq_valid``, ``wq_ready``
     - Burst header
   * - ``wq_addr[47:0]``, ``wq_len[3:0]``, ``wq_job[1:0]``
     - 32-byte aligned address, beats minus one, tag. The burst does not
       cross 4 KiB.
   * - ``wq_drop``
     - With the header: the burst is not written. The master discards its
       beats once they are all in the buffer, issues no address for it, and
       does not count it in ``wr_pending``.
   * - ``wd_valid``, ``wd_ready``
     - Beat. ``wd_ready`` is low only while the write buffer is full.
   * - ``wd_data[255:0]``, ``wd_strb[31:0]``
     - Beat data and strobes
   * - ``wr_pending[3:0]``
     - Per tag: a header of that tag without ``wq_drop`` has been accepted and
       its response has not arrived. It rises in the cycle after the header
       handshake.
   * - ``wdone_valid``, ``wdone_job[1:0]``, ``wdone_resp[1:0]``
     - Pulse per data burst response
   * - ``rec_valid``, ``rec_ready``, ``rec_addr[47:0]``, ``rec_data[255:0]``
     - Host: a one-beat completion record, all strobes set. Served ahead of
       data bursts whose address has not been issued.
   * - ``rec_done_valid``, ``rec_done_resp[1:0]``
     - Pulse per record write response, registered like ``wdone_valid`` in
       the cycle after the B handshake

The write buffer holds 32 beats, two bursts of 16. Because beats arrive in
header order, the oldest burst that has not been issued always fits in the
buffer, so the buffer cannot fill with beats that wait on each other.

A burst of a poisoned job is dropped rather than written. A beat is committed
once the epilogue takes it from its staging buffer into its output queue, and a
committed beat is always handed over, whatever the poison of its tag. A header
is formed only after the last beat it claims has been committed, so every beat
of a header is on its way when the header is offered. When the epilogue meets
a poisoned row while a burst is open, it sends every committed beat of that
burst, including a beat still on offer, under a header with ``wq_drop``, and
skips the uncommitted rest of the row. An open burst always has at least one
committed beat, so a drop header never claims zero beats. A header of a job
poisoned while it waits in the epilogue is sent with ``wq_drop`` as well, from
the cycle after the poison bit rises. Only ``wq_drop`` of an offered header may
change, never its length.

A header that the master accepted without ``wq_drop`` is cancelled if its tag
is poisoned (through the master's poison register) when it reaches the head of
the header queue. It waits there for its beats and until every issued burst
has its response, then its beats are discarded and ``wdone_valid`` answers it
with OKAY in place of a write response. The pending count of its tag and the
order of ``wdone_valid`` therefore stay as if it had been written, and no B
response can meet the cancel because none is outstanding.

Compute: sequencer to scratchpad
--------------------------------

One command per tile and panel, in loop order. The feeders stream the groups of
consecutive commands back to back.

.. list-table::
   :header-rows: 1

   * - Signal
     - Description
   * - ``cmp_valid``, ``cmp_ready``
     - Handshake
   * - ``cmp_job[1:0]``, ``cmp_half``
     - Tag and half to read
   * - ``cmp_ti[3:0]``, ``cmp_tj[3:0]``
     - Tile row and column within the block
   * - ``cmp_groups[3:0]``
     - Groups of 32 K steps in the panel (1 to 8)
   * - ``cmp_kv_last[5:0]``
     - Valid K steps in the last group (1 to 32)
   * - ``cmp_mv[5:0]``, ``cmp_nv[5:0]``
     - Valid rows and columns of the tile (1 to 32)
   * - ``cmp_slot[3:0]``
     - Accumulator slot of the tile
   * - ``cmp_first``, ``cmp_last``
     - First and last panel of the tile
   * - ``cmp_release``
     - The half is free after this command's last read
   * - ``cmp_a_pitch[4:0]``, ``cmp_b_pitch[4:0]``, ``cmp_b_base[7:0]``
     - Placement of the two panels (the A region starts at word 0)

The scratchpad pulses ``half_free`` with ``half_free_id`` when the feeders have
read the last word of a command marked ``cmp_release``.

Array inputs
------------

A group starts at cycle t0. Lane i of A presents A[i][k] in cycle t0 + i + k and
lane j of B presents B[k][j] in cycle t0 + j + k, for k = 0 to 31. Lanes carry
raw element codes (an MXFP4 element in bits 3:0 with bits 7:4 zero). Masked
elements (rows, columns or K steps outside the job) are presented as zero
codes.

.. list-table::
   :header-rows: 1

   * - Signal
     - Description
   * - ``arr_a_code[32·8-1:0]``, ``arr_b_code[32·8-1:0]``
     - Lane i in bits 8i+7:8i
   * - ``arr_a_fmt[32·2-1:0]``
     - Per A lane: 0 INT8, 1 E4M3, 2 E5M2, 3 E2M1, skewed with the data
   * - ``arr_a_last[31:0]``
     - Per A lane: this element is K step 31 of its group

Outside a group's window every lane carries a zero code, because a cell
knows a group only by its end marker. The array checker asserts this.
``arr_a_fmt`` is ignored outside a group's window, because a zero code is a
zero in every format.

Row i of the array delivers the finished group sum of column j in cycle
t0 + ``BMX_ARRAY_LAT`` + i + j (``BMX_ARRAY_LAT`` is 40) on ``row_valid[i]``,
``row_sum`` (54 bits per row, two's complement at the format's fixed point),
``row_nan``, ``row_pinf`` and ``row_ninf``. When a flag is set the sum is
undefined and is ignored by the row units.

Group control: scratchpad to row accumulate units
-------------------------------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Description
   * - ``grp_valid``
     - Pulse in cycle t0 of every group
   * - ``grp_job[1:0]``, ``grp_slot[3:0]``
     - Tag and accumulator slot
   * - ``grp_first``
     - First group of the tile. The result is written without a read.
   * - ``grp_last``
     - Last group of the tile. The row's values for this slot are final once
       written.
   * - ``grp_fmt[1:0]``
     - Input format of the group (0 INT8 with INT32 accumulation, 1 E4M3,
       2 E5M2, 3 MXFP4 with FP32 accumulation), which fixes the group sum's
       least significant bit
   * - ``grp_ascale[32·8-1:0]``
     - E8M0 scale of each A row for the group (127 when the format has none)
   * - ``grp_bscale[7:0]``
     - Stream: in cycle t0 + j it holds the E8M0 scale of column j for the
       group that started at t0

Drain: sequencer to row accumulate units
----------------------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Description
   * - ``dr_valid``, ``dr_ready``
     - One command per block row (32 rows of bn tiles)
   * - ``dr_job[1:0]``, ``dr_slot0[3:0]``, ``dr_bn[4:0]``
     - Tag, slot of the first tile (the row's tiles use consecutive slots),
       tiles in the row
   * - ``dr_mv[5:0]``
     - Valid rows. Rows at or beyond it are not drained.
   * - ``dr_done``
     - Pulse from the row units when every word of the command has been read,
       which frees its slots

Each row is drained once its row unit has written the last value of every
slot of the command. The drain alternates between two row units, so the words
of rows 2p and 2p+1 interleave. A row's words are emitted in increasing word
order, and at most two rows are open at a time.

A word reaches ``ep_valid`` three cycles after the drain chooses its read,
through the macro read, the macro data and a group register. The group
register holds the OR of the eight row units of its group, so the 32:1 data
mux is split into an 8:1 mux behind the macros and a 4:1 mux ahead of the
output. The word passes straight to ``ep_valid`` when the four-entry output
queue is empty and ``ep_ready`` is high, and enters the queue otherwise. Every
read is issued only when the queue has room for all words in flight.

.. list-table::
   :header-rows: 1

   * - Signal
     - Description
   * - ``ep_valid``, ``ep_ready``
     - One accumulator word to the epilogue
   * - ``ep_job[1:0]``, ``ep_row[4:0]``, ``ep_word[5:0]``, ``ep_fp``
     - Tag, row in the tile, word within the C row segment (tile column · 4
       + word), accumulator type
   * - ``ep_data[255:0]``
     - Eight accumulators, column 8·(word mod 4) + e in bits 32e+31:32e
   * - ``ep_last``
     - Last word of the drain command

Stores: sequencer to address generator to epilogue
--------------------------------------------------

The sequencer sends a store command (``st_valid``, ``st_ready``, ``st_job``,
``st_tm[10:0]``, ``st_tn0[10:0]``, ``st_bn[4:0]``, ``st_first``) together with
each drain command, in the same order, only when the job's C gate is open.
The address generator turns it into one C row segment per valid row
(``seg_valid``, ``seg_ready``, ``seg_job``, ``seg_addr[47:0]``,
``seg_bytes[12:0]``, ``seg_row[4:0]``, ``seg_last``) and issues the C input and
column vector reads that the job needs. The epilogue packs each row's words
into beats at the segment's address, splits bursts at 16 beats and at 4 KiB,
and pulses ``st_done`` with ``st_done_job`` after the last burst header of a
store command has been accepted.

A row that starts where the previous row of the same store command ends, and
is queued by the time that row's last beat leaves staging, continues that
row's burst. If it starts inside the previous row's last beat, the two rows'
parts of that beat are merged by their strobes into one beat, so a dense C
takes the same bursts at any base. A row that both starts and ends
inside the previous row's last beat is the exception. It gets a burst of its
own, so that beat is written more than once, each time with the strobes of its
own bytes.

A job is finished when all of its store commands have their ``st_done`` and its
``wr_pending`` bit has been low for a cycle after that.

The C input and the column vectors pass from the address generator to the
epilogue through these signals.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Description
   * - ``seg_vector``
     - agen to epi
     - With the segment: the first row of a block whose column scale or bias
       has been requested. The epilogue holds the row until every vector word
       has arrived.
   * - ``vec_idle``
     - epi to agen
     - Level: the epilogue holds no segment or word that still reads the
       vector RAM. Vector reads of a new block are issued only while it is high.
   * - ``cin_free_valid``, ``cin_free_words[6:0]``
     - epi to agen
     - Pulse: the last C element of a row has been read from the ring, which
       frees its words.

A C row of b bytes takes ceil(b/32) ring words at consecutive addresses from
the write pointer, in segment order. The address generator issues a C input
read only when the free words cover the row plus 64 more, because two rows in
the epilogue can finish out of order and the later row is freed first. The
column scale of block column c is in vector word c/8 and the bias in word
64 + c/8, so the vector reads use destination addresses 0 and 64.

Memories
--------

Besides the memories of the architecture, the epilogue holds a reorder
buffer of 256 beats (two 128 × 288 RAMs, about 9 KiB), two 2 KiB vector RAMs
for column scales and biases, and the 8 KiB C-input ring. Each row reserves its
beats in the reorder buffer before its first word is converted, so two rows of
a 1 × 16 FP32 block can be packed at once, and each beat leaves it in address
order as soon as the beats before it are present. The AXI master holds a
write buffer of 32 beats.

Every RAM is reached through ``bmx_ram_sp`` (single port, one-cycle read) or
``bmx_ram_1r1w`` (one read and one write port, one-cycle read). Flip-flop queues
use ``bmx_fifo``.

Latency budget
--------------

The latency target is measured by the ``latency`` test (``make test``). It
times one 32×32×32 INT8 job with dense A, B and C and INT32 output, with
200-cycle reads and 50-cycle write responses, from the accepted RING_TAIL write
(cycle 0) to ``irq``. The job runs once with A, B and C at 32-byte aligned
bases and once with A at 0x1000_0033, B at 0x1100_0032 and C at 0x1200_000F.
It takes 863 cycles at the aligned bases and 865 at the unaligned ones. Every
step below was traced in that run, at the AXI port and at the unit ports. The
K steps are taken from ``arr_a_last``, whose lane 0 rises 31 cycles after the
first K step of a group and whose lane 31 rises at the last.

.. list-table::
   :header-rows: 1

   * - Step
     - Aligned, to
     - Cycles
     - Unaligned, to
     - Cycles
   * - Descriptor fetch, until its read completes at the host
     - 210
     - 210
     - 210
     - 210
   * - Descriptor check, until the job is handed to the sequencer
     - 213
     - 3
     - 213
     - 3
   * - First read issue (block shape, load command, walker, first AR of A)
     - 225
     - 12
     - 225
     - 12
   * - Last operand beat (A and B, the first returned 200 cycles after its
       AR)
     - 489
     - 264
     - 495
     - 270
   * - First K step, when the first group enters the array
     - 500
     - 11
     - 506
     - 11
   * - Last K step, K step 31 on the last lane
     - 562
     - 62
     - 568
     - 62
   * - Collection, row accumulate units and the wait for the first drain
     - 600
     - 38
     - 601
     - 33
   * - Drain, first to last accumulator word into the epilogue
     - 727
     - 127
     - 728
     - 127
   * - Conversion and packing of the last word, to its beat in the write
       buffer
     - 737
     - 10
     - 739
     - 11
   * - Write data, to the last data beat on W
     - 755
     - 18
     - 757
     - 18
   * - Last data write response
     - 806
     - 51
     - 808
     - 51
   * - Job done and completion record address
     - 810
     - 4
     - 812
     - 4
   * - Record write response
     - 862
     - 52
     - 864
     - 52
   * - Interrupt
     - 863
     - 1
     - 865
     - 1

At the unaligned bases each operand is read in three bursts of 16, 16 and 3
beats, because a request of whole rows that starts inside a beat covers at most
15 words in 16 beats. The 6 extra beats delay the K steps, but the drain
starts within a cycle of the aligned case. C takes 129 beats in 9 bursts,
against 128 in 9, because the rows are written as one run that starts inside
its first beat (Stores: sequencer to address generator to epilogue).

The descriptor check takes two cycles. It starts in the cycle after the
descriptor's read completes, from the words held in the prefetch slot, so that
no read data port reaches the extent products. It forms those products in
carry-save form in its first cycle and resolves the last byte of every operand
in its second. The B panel's first request follows the A panel's by
one cycle, so both operands stream back in one run of 64 beats.

A word of a job without column scale, bias or C input takes 5 cycles through
the conversion, and 2 if it is an integer that stays one (INT32 or INT8
output), against 23 with any of those steps. The 10 cycles of the last word
are its queue entry, the 2 conversion stages, the packing stage, the reorder
buffer and its output queue, and the wait behind the last beat of the row
drained alongside it. The W channel runs without a gap from the first data
address, so the last data beat leaves one burst after the last beat enters the
buffer. The record write response is registered in the AXI master, so its
row takes 52 cycles.
