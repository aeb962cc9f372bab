Verification
============

Formal proofs
-------------

``make formal`` runs SymbiYosys on the units where simulation is least likely
to reach a fault: record order, half and slot ownership, bank conflicts,
completions that could be lost or repeated, and the drain. Each task reads one
unit, at its own parameters and from the shipped RTL, into a formal wrapper
in ``dv/formal`` through Yosys's ``read_slang``. The wrapper drives the unit's
inputs freely, constrains them with assumptions that encode the interface
contract of the microarchitecture specification, keeps small trackers of what
has been issued and answered, and states each property as an immediate
assertion of one expression. The script keeps only the logic in the cone of
the assertions and assumptions, so data paths drop out. The target runs four
tasks at a time with a limit of 1,800 seconds each, and fails if ``sby`` is
missing or any task ends in anything but PASS. A proof (``prove``, abc pdr) is
unbounded. A bounded task (``bmc``, abc bmc3) covers every trace of the stated
number of cycles from reset and says nothing beyond it.

The sizes are those at which requests collide. The sequencer holds at most two
jobs at once, of 1 to 64 rows and columns (up to a 2 × 2 block on slots 0 to 3)
and 1 to 512 K steps, in any input format but MXFP4. The AXI master has at
most two requests open (descriptor or unit, 1 to 64 bytes, so a request may
split at 4 KiB), a memory that answers read bursts in order within an ID and
in any order across IDs, and write bursts of up to four beats whose header
comes ahead of their beats. Dropped bursts (``wq_drop``) and headers that
follow their beats are not covered. The drain runs with
two row units and commands of one or two tiles on slots 0 to 3. The row
unit's proof takes drain reads in odd frame phases as given, which the drain's
own task checks. Every assumption sits in the wrapper under a comment.

The progress property is ``a_read_progress`` of the AXI master. Progress of
whole jobs is checked by the liveness property of the pipeline model (see
Model checking), not by a proof.

.. list-table::
   :header-rows: 1
   :widths: 22 34 12 12 10 10

   * - Task (unit)
     - Properties
     - Mode
     - Depth
     - Result
     - Time
   * - ``bmx_host_comp`` (``bmx_host_comp``)
     - ``a_ring_order``: every record carries the ring index after the
       previous record's, none skipped or repeated. ``a_head_order``:
       RING_HEAD moves only with a record. ``a_good_after_done``: a good
       record only for a good done. ``a_one_good_owed``: one good record owed
       at a time.
     - prove
     - unbounded
     - PASS
     - 64
   * - ``bmx_seq_own`` (``bmx_seq``)
     - ``a_load_free_half``: no load of a half between the first compute
       command on it and its release (or the feeders going idle).
       ``a_compute_loaded``: no compute command on a half with a load or read
       completion outstanding. ``a_done_oldest``: good dones in ring order.
       ``a_done_stored``: a good done only after every store of the job is
       done and its ``wr_pending`` bit has been low for a cycle.
       ``a_slot_first_free``, ``a_slot_own``, ``a_slot_range``: a tile's
       first panel on a free slot, its later panels on its own slot.
       ``a_drain_finished``: a drain only of slots whose last panel was sent.
       ``a_fence``: a fenced job loads only as the oldest, with no record
       owed. ``a_store_gate``: stores only for the oldest job with no record
       owed (the C gate). ``a_flush_idle``: the flush only with the units idle
       and no job read or write outstanding.
     - bmc
     - 20 cycles
     - PASS
     - 84
   * - ``bmx_seq_clean`` (``bmx_seq``)
     - ``a_done_clean``: no good done for a job that has seen an error
       response. ``a_discard_error``, ``a_error_done_error``: a job is
       discarded, and an error done offered, only while ``seq_error`` holds
       the host's descriptor fetch.
     - bmc
     - 20 cycles
     - PASS
     - 48
   * - ``bmx_spad`` (``bmx_spad``)
     - ``a_bank_write_read_a``, ``a_bank_write_read_b``,
       ``a_bank_read_a_read_b``: no two accesses meet in one bank in one
       cycle. ``a_read_owned``: the feeders read only a half that an accepted
       command names.
     - prove
     - unbounded
     - PASS
     - 20
   * - ``bmx_axi_read`` (``bmx_axi``)
     - ``a_rdone_owed``: every read completion matches an open request by
       destination, address and tag, so none is repeated. ``a_rw_owed``: read
       words go only to the destination of an open request.
       ``a_read_idle``: an idle port owes no completion except to a request
       of a poisoned job, which may be dropped. ``a_read_progress``: once
       every issued burst has been answered, an open request completes
       within 4 cycles. ``a_rerr_owed``, ``a_rerr_resp``: an error beat is
       reported for an open request of its destination and tag, with an
       error response.
     - bmc
     - 12 cycles
     - PASS
     - 109
   * - ``bmx_axi_write`` (``bmx_axi``)
     - ``a_wdone_owed``: every write response matches an open burst of its
       tag. ``a_pending``: ``wr_pending`` is high exactly while a burst of the
       tag waits for its response. ``a_write_idle``: an idle port owes no
       response. ``a_rec_done_owed``: a record response only for a record.
       ``a_cancel_poisoned``: a write burst is cancelled only for a poisoned
       tag and only while no burst is outstanding.
     - bmc
     - 20 cycles
     - PASS
     - 15
   * - ``bmx_row_acc`` (``bmx_row_acc``)
     - ``a_rmw_read_phase``, ``a_rmw_write_phase``: the accumulator read in
       frame phase 6 and its write in phase 0, for any grouping of sums 32 or
       more cycles apart. ``a_port_exclusive``: so with drain reads in odd
       phases (``a_read_phase`` below), the macro port is never asked twice.
     - prove
     - unbounded
     - PASS
     - 33
   * - ``bmx_racc_drain`` (``bmx_racc_drain``, two row units)
     - ``a_read_owned``: each read is a word of the oldest command, of a row
       below its ``mv``, from a final slot. ``a_read_once``: no word read
       twice. ``a_done_all``: at ``dr_done`` every word of the command has
       been read. ``a_read_phase``: each unit is read in its odd frame
       phases. ``a_done_owed``, ``a_ep_owed``, ``a_words_held``,
       ``a_idle_drained``: one done per command, and every word read reaches
       the epilogue once.
     - bmc
     - 14 cycles
     - PASS
     - 4

Times are wall-clock seconds of one ``make formal`` run with four tasks at a
time, on a machine whose load average was about 19 during the run, and
include the Yosys steps. The whole target took 1 minute 33 seconds. Four
tasks ran past 240 seconds in a run at a load average of 32, so the limit is
set well above these times.

The miter of matrix mutant row 14 in ``dv/formal/mutants`` is not a task of
``make formal``, because it needs the mutated copy of ``bmx_seq_fail``.
``make mutants`` runs it as that row's test (see Mutation testing, Matrix
engine results).

On the shared machine abc pdr did not converge within five minutes on the
sequencer, the AXI master or the drain, so their tasks are bounded. Twenty
cycles from reset reach one complete job of one tile and the loads and compute
of a second. The read side of the AXI master keeps 16 read ID contexts
whatever the number of requests, and 12 cycles take a request through issue,
data and completion with room for the progress bound. Ten cycles on the write
side cover a burst from header to response and a record behind it. The drain's
14 cycles cover a complete command of one tile with rows in both units.

``bmx_seq_clean`` found a fault in the RTL, at cycle 18. The AXI master
lowers a tag's ``wr_pending`` bit in the same cycle as it pulses the error
response of that tag's last burst, and the sequencer's done check (finished,
not poisoned, ``wr_pending`` low) passed in that cycle because the poison
follows a cycle later. A job whose last write response was an error got a
good done, and the error was then charged to the next job. The sequencer now
also holds the done while an error response of the head job arrives, and the
task passes. The top-level test ``axi_write_error_last`` places the error on
the last C burst of a job, and the checker assertion ``a_done_clean`` stopped
it at the old RTL.

Each property is also written as a concurrent assertion in the bound checkers
of ``dv/checkers``, which every top-level test runs under Verilator with
``--assert``.

.. list-table::
   :header-rows: 1

   * - Formal property
     - Checker assertion
   * - ``a_ring_order``, ``a_head_order``
     - ``a_rec_ring_order``, ``a_rec_next`` (host)
   * - ``a_good_after_done``, ``a_one_good_owed``
     - ``a_rec_good_owed``, ``a_one_good_owed`` (host)
   * - ``a_load_free_half``, ``a_compute_loaded``
     - ``a_ld_half_unread``, ``a_start_free``, ``a_cmp_computing`` (sequencer)
   * - ``a_done_oldest``, ``a_done_stored``, ``a_done_clean``
     - ``a_done_order``, ``a_done_written``, ``a_done_clean`` (sequencer)
   * - ``a_slot_first_free``, ``a_slot_own``, ``a_drain_finished``
     - ``a_first_on_free``, ``a_next_on_accumulating``, ``a_drain_done``
       (sequencer)
   * - ``a_fence``, ``a_store_gate``, ``a_flush_idle``
     - ``a_fence``, ``a_st_gate``, ``a_flush_idle`` (sequencer)
   * - ``a_discard_error``, ``a_error_done_error``
     - ``a_discard_error``, ``a_error_done_error`` (sequencer)
   * - bank conflicts, ``a_read_owned`` (scratchpad)
     - ``a_bank_write_read_a``, ``a_bank_write_read_b``,
       ``a_bank_read_a_read_b``, ``a_write_other_half`` (scratchpad)
   * - ``a_rdone_owed``, ``a_wdone_owed``, ``a_pending``
     - ``a_rdone_owed``, ``a_wdone_owed``, ``a_pending_bursts`` (AXI)
   * - ``a_write_idle``, ``a_rec_done_owed``
     - ``a_idle`` (AXI), ``a_rec_done_expected`` (host)
   * - ``a_rerr_owed``, ``a_rerr_resp``, ``a_cancel_poisoned``
     - ``a_rerr_report``, ``a_rerr_beat``, ``a_cancel`` (AXI)
   * - ``a_rmw_read_phase``, ``a_rmw_write_phase``, ``a_port_exclusive``
     - ``a_read_phase``, ``a_write_phase``, ``a_port_exclusive`` (row unit)
   * - ``a_read_owned``, ``a_read_once``, ``a_done_all``, ``a_read_phase``
     - ``a_drain_final``, ``a_drain_once``, ``a_drain_complete``,
       ``a_drain_phase`` (row accumulate units)

Three properties have no checker counterpart: ``a_rw_owed`` and
``a_read_idle`` need the per-request tracker of the formal wrapper, and
``a_read_progress`` is a bounded-response property that a simulation can only
sample.

Planted faults
~~~~~~~~~~~~~~

Every task was run against copies of the RTL (outside the repository), each
with one planted fault, and each copy failed on the property named, at the
cycle given. The drain and AXI faults were run again after the drain and the
write path changed, with the same results. No fault was planted for
``a_compute_loaded``, ``a_done_oldest``, ``a_fence``, ``a_flush_idle``,
``a_slot_own``, ``a_drain_finished``, ``a_head_order``, ``a_rw_owed``,
``a_read_idle``, ``a_read_progress``, ``a_write_idle``, ``a_rec_done_owed``,
``a_bank_write_read_b``, ``a_read_owned`` (scratchpad and drain),
``a_rmw_write_phase``, ``a_done_all``, ``a_done_owed``, ``a_ep_owed``,
``a_words_held``, ``a_idle_drained`` and ``a_rerr_resp``, so these have been
shown to hold but not to fail.

.. list-table::
   :header-rows: 1

   * - Unit
     - Fault
     - Failing property (cycle)
   * - ``bmx_host_comp``
     - record index taken from the next head instead of the head
     - ``a_ring_order`` (4)
   * - ``bmx_host_comp``
     - ``done_ready`` no longer waits for the record port to be idle
     - ``a_one_good_owed`` (7)
   * - ``bmx_host_comp``
     - an error record carries the good code
     - ``a_good_after_done`` (4)
   * - ``bmx_seq``
     - a load starts on a half in any state but loading
     - ``a_load_free_half`` (14)
   * - ``bmx_seq``
     - a first panel is built without a free slot
     - ``a_slot_first_free`` (15)
   * - ``bmx_seq``
     - the C gate is always open
     - ``a_store_gate`` (18)
   * - ``bmx_seq``
     - the done no longer waits for ``wr_pending``
     - ``a_done_stored`` (17)
   * - ``bmx_seq``
     - the done check without the hold for a write error (the RTL before the
       fix)
     - ``a_done_clean`` (18)
   * - ``bmx_spad``
     - the B stream reads the same bank as the A stream
     - ``a_bank_read_a_read_b`` (5)
   * - ``bmx_spad``
     - the A stream reads the other half
     - ``a_bank_write_read_a`` (5)
   * - ``bmx_axi``
     - a read completion is repeated
     - ``a_rdone_owed`` (10)
   * - ``bmx_axi``
     - ``wr_pending`` is held low
     - ``a_pending`` (3)
   * - ``bmx_axi``
     - record responses are also reported as data responses
     - ``a_wdone_owed``, ``a_pending`` (5)
   * - ``bmx_axi``
     - an error beat is reported with the tag of the word stage
     - ``a_rerr_owed`` (8)
   * - ``bmx_axi``
     - a burst is cancelled while earlier bursts wait for their responses
     - ``a_cancel_poisoned`` (4)
   * - ``bmx_row_acc``
     - the alignment delay is one cycle off
     - ``a_rmw_read_phase``, ``a_port_exclusive`` (9)
   * - ``bmx_racc_drain``
     - even rows are read in the wrong frame phase
     - ``a_read_phase`` (6)
   * - ``bmx_racc_drain``
     - the word count of even rows does not advance
     - ``a_read_once`` (8)

Model checking
--------------

Two Murphi models check the ownership and ordering rules of the engine. They
are run by ``make model`` outside CI with rumur, whose C output is compiled with
``-O2 -mcx16``. The verifier runs on one thread with unpacked states. A run
fails on any assertion, invariant, liveness or deadlock error, on a cover
statement that is never reached, or past five minutes. Both models count a
state with no enabled rule as a deadlock. The pipeline model always has an
enabled rule, so its progress is checked by a liveness property instead: from
every reachable state, a state must be reachable in which every job has its
record and the engine is quiet. There the ring restarts.

The message-level model (``model/bmx_order.m``) treats every unit as one step
per message. It has three jobs of two K panels and two tiles, two halves and
one injected error (read, C write or completion record). It checks half and
slot ownership, the C gate, completion order, that no late read beat lands in
a buffer after an error, that C is written at most once per job across a halt
and resume, and that the ring always finishes. The job and panel of a free
half, the job of a free slot and the record that is not in flight are
undefined. It explores 2,345 states in under a second (``make model``).

The message-level model has no cycles, registers or stalls, so it says nothing
about the sequencer's pipeline. Every job's store waits for the previous
record, whether or not the job has C input, and there is no fence. Each half
takes two read bursts, MX scales and column vectors are not read, and
descriptors are handed over without prefetch. The ring holds three jobs and
does not wrap. One error is injected per run, and error codes are not
checked.

The pipeline model (``model/bmx_seq_pipe.m``) follows the sequencer cycle by
cycle. A clock rule computes every register of the next cycle from the current
one. The inputs of that cycle are chosen by two rules. The first latches
half_free, dr_done, st_done, a write response, done_ready, the response to a
completion record and the next job. The clock rule itself chooses the ld, cmp,
dr and st ready signals and a read completion, an ld_issued, or both for one
kind. A single rule over all these choices would test 16,320 guards in every
state, which took most of the run time. It holds the job tags, records, fail and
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
     - 2, each one block of one tile. The second has C input and no fence, so
       it loads and computes beside the first and its drain and store wait at
       the C gate.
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
     - Dones leave in ring order. A job stores (and reads its C input) only
       after the record of the previous job has come back. At most one good
       record is owed.
   * - Progress
     - From every reachable state the ring can still finish, with every job
       recorded and the engine quiet (a liveness property). The ring restart
       is also a cover statement.

The pipeline model leaves out the MXFP4 scale kinds, edge tiles, jobs of more
than one tile, row or block, the fence, read bursts of more than one
completion per kind, and more than one load-side and one drain-side completion
in the same cycle. Error codes and responses are not checked. A write error
poisons its job in the cycle in which the job's pending writes fall, whereas
the RTL poisons it a cycle later, so the model cannot show the fault that the
formal task ``bmx_seq_clean`` finds. The model comment lists the details.

With the second job unfenced and both jobs at the earlier shapes (a block of
two tiles in two rows, then two blocks of one tile), the model did not finish
within ten minutes, and neither did either shape alone with the other job cut
to one tile (all on the shared machine at a load average near 30). It was cut
to one tile per job. Jobs of several tiles, rows and blocks remain in the
message-level model, which has two tiles per job, and the fence in the formal
proof of the sequencer (``a_fence``) and the top-level tests.

At one tile per job the model has 41,811 cycle states. With all inputs chosen
by the clock rule, it took 487 seconds at a load average of 28, past the
five-minute limit. Its idle fields were already undefined, apart from the
sequence numbers of the record queue, which were never read and were removed.
The tags and halves are ordered, so symmetry does not apply. Nearly all of the time went to
testing the guard for every combination of inputs, which is why the inputs
were split over two rules rather than behaviour dropped. The split model has
the same 41,811 cycle states (counted by a cover statement on a copy) and
85,510 states with latched inputs, 127,321 in all. ``make model`` took 92
seconds, including both C compiles, at a load average of 12. The pipeline
model ran for 51 seconds, of which the search took about 15 and the liveness
proof the rest. It finds no error and no liveness failure, and reaches every
cover statement, including the C gate holding the second job
and the ring restart. ``model/run.sh`` installs rumur where it is missing.

A copy of the model without the C gate (the drain head no longer waits for
the previous record) stops on "stores start before the previous record came
back" after 124,850 states. A copy whose host offers no job after an error
fails the liveness property. Earlier copies with a planted fault were stopped
by the matching check for a first panel built without a free slot and for a
load started on a half that is still being read. The unfenced second job gave
no counterexample, so no new directed test came from the model.

Its first runs found three gaps in the environment
rules that the sequencer relies on: a store completes only after the drain of
its own row has been sent, a half may still be marked COMPUTING by a job that
has already finished, and spad_idle must cover compute commands that carry no
release, because the half of a poisoned job is freed by the flush without a
half_free.

Poison timing
-------------

An AXI error response poisons its job and every later job, and the write path
must then write or drop each C burst whatever the cycle in which the poison
reaches it. Two cycles matter most (rows 15 and 16 of the design review): the
cycle in which a burst header is accepted, and a cycle in which a beat waits
at the input of a full write buffer. Neither the header handshake nor the
latency from an error response to the poison can be seen at the ports, so the
poison tests sweep the error over a window of cycles around a write transfer
that the memory model controls.

The memory model is armed before the jobs of a point are submitted. It then
holds back the first error response that falls due (an error read beat, or
the error write response of an earlier C burst) and releases it at a set
offset from a write transfer that it grants itself. With an AW anchor it lets
a number of C bursts through (the skip), then holds AWREADY low and grants the
first C address offered. A completion record offered in that time is let
through. With a W anchor it holds WREADY low in the same way and grants the
first beat offered of a C burst. The offset is the release cycle minus the
grant cycle, so the error handshake lands that many cycles after the anchored
handshake, or later when RREADY is low. Each point logs the difference it
measured and fails if the anchored transfer does not belong to a C burst.

The grant comes a fixed lead after the first offer, as many cycles as the
most negative offset of the test (6 in the regression, 14 in the sweep).
The release therefore moves against the engine's own write stream as the
offset changes, and not only against the grant. In half of the points the
held channel stays low for a further 150 cycles (the fill). With an AW
anchor, WREADY is held low from the offer to the grant as well, so the write
buffer fills behind the held address. The buffer cannot be seen at the ports,
so each point logs a lower bound of the beats it holds at the grant, which is
the beats of issued bursts whose W has not been sent plus the beats of the
held address. Outside the held channel, the grant
and the release, every ready and valid of the memory model is deasserted at
random in 10% of cycles. Reads return after 30 to 34 cycles and write
responses after 16 to 24 cycles.

Each point queues one doorbell of a 32×32×32 job, the storing job, the job
that fails (the same job for the first two sources below) and two later jobs,
the second with C input. From point to point the response alternates between
SLVERR and DECERR, the storing job's C input between off and on, and its
shape among INT32 rows of 128 elements (16-beat bursts), BF16 rows of 200
elements at a C base 6 bytes into a beat with a 448-byte stride, and FP32
rows of 96 elements with ReLU and column scale. The skip runs from 0 to 2 for
the write response and from 0 to 3 for the reads. It is 0 for a C input read,
because the held beat stops the drain within a few rows and the model would
otherwise wait for a C address that is never offered.

.. list-table::
   :header-rows: 1

   * - Source
     - Error
     - Code
   * - Write response
     - The C burst that holds row 6 of a 40-row job
     - 0x15
   * - Read of the storing job
     - A row M − 8 of a job of two block rows (M of 136 or 200), or C input
       row M − 8 when the job has C input. The first block row is stored
       while an A beat is held, and the rows ahead of row M − 8 while a C
       input beat is held.
     - 0x11, 0x14
   * - Read of the next job
     - A row 20 of a 64×64×64 job that loads while the 40-row job ahead of it
       stores
     - 0x11

After the error record the environment resumes, the discarded jobs run again
and a clean job follows. Before the next point the scoreboard checks the
point in full: C of every good job against the reference model, every owned
byte written once by a good job and at most once by the failed job, no byte
outside C and the completion ring, the failed job's record and code,
STATUS, ERROR_INFO with its response, and the write order below. The cycle
watchdog and a limit of 200,000 cycles on each wait for completions stop a
hang. The next point allocates its jobs again from the same start address
with clean write counts.

.. list-table::
   :header-rows: 1

   * - Test
     - Anchor and source
     - Offsets, fills
     - List
   * - ``poison_aw_write``, ``poison_aw_read``, ``poison_aw_next_read``
     - AW, each source
     - −6 to +3, fill 0 and 150 (20 points)
     - regression
   * - ``poison_w_write``, ``poison_w_read``, ``poison_w_next_read``
     - W, each source
     - −6 to +3, fill 0 and 150 (20 points)
     - regression
   * - ``poison_sweep``
     - both anchors, every source
     - −14 to −7 and +4 to +10, fill 0 and 150 (180 points)
     - long

The plusargs ``+POISON_FIRST=``, ``+POISON_LAST=`` and ``+POISON_FILLS=``
replace the window and the fills of a test (fill letters ``0``, ``f`` for 150
cycles, and ``a`` for 150 cycles with an AW anchor that leaves WREADY free).

Whether a point reached the cycle it aims at is recorded by three cover
points of the epilogue checker, on the epilogue's own ports:
``c_poison_header`` (a poison bit rises in the cycle in which a header of that
tag is accepted), ``c_poison_beat_held`` (a poison bit rises while a beat is
offered with ``wd_ready`` low) and ``c_drop_before_beats`` (a drop header is
accepted before every beat it claims has been handed over). The counts below
come from the coverage data of one ``make test`` run, each test at its own
seed. Every point of these runs passed.

.. list-table::
   :header-rows: 1

   * - Test
     - Points
     - ``c_poison_header``
     - ``c_poison_beat_held``
     - ``c_drop_before_beats``
   * - ``poison_aw_write``
     - 20
     - 1
     - 6
     - 10
   * - ``poison_aw_read``
     - 20
     - 2
     - 0
     - 6
   * - ``poison_aw_next_read``
     - 20
     - 0
     - 2
     - 0
   * - ``poison_w_write``
     - 20
     - 0
     - 8
     - 13
   * - ``poison_w_read``
     - 20
     - 0
     - 0
     - 6
   * - ``poison_w_next_read``
     - 20
     - 0
     - 2
     - 0
   * - ``poison_sweep``
     - 180
     - 3
     - 32
     - 60

The cycle of a header handshake is reached rarely. Apart from these tests,
only ``c_input_read_error_decerr`` reached ``c_poison_header`` (once) and
``random_errors_long`` reached ``c_drop_before_beats`` (once).
``c_poison_beat_held`` counts any poison bit, so the sources that poison the
next job reach it with a beat of the storing job. They cannot reach
``c_poison_header``, since the headers of that time belong to the storing
job, which is not poisoned. Before the lead was added, on an earlier revision
of the design, 159 points of the write response source with an AW anchor,
over offsets of −40 to +12 and every fill, never reached ``c_poison_header``.
A negative offset then delayed only the grant, and the release came in the
same cycle after the offer whatever the offset.

The poison tests use INT8 inputs only and inject one error per point. No
point places the error on a completion record, a descriptor, scale or vector
read, or next to a reset, and offsets outside −14 to +10 cycles are not run.

Write order on the bus
----------------------

The write-order monitor of the testbench (``order_monitor.svh``) watches both
ports in every top-level test. It follows the completion ring through the
register writes that were answered OKAY, pairs every W burst with its AW, and
takes an AW into the ring as a completion record. It checks the rules of the
interface specification's sections on ordering, completions and errors that
can be seen without knowing which job a burst belongs to.

.. list-table::
   :header-rows: 1

   * - Rule
     - Check at the ports
   * - A record follows every data write response of its job, and the next
       job's C writes wait for the record's response
     - No record is issued while a C burst waits for its response, and no C
       address is issued while a record waits for its response.
   * - Records are written in ring order, one beat with all strobes set and
       the valid bit
     - Every record goes to the slot after the previous one (slot 0 after a
       reset or a write to RING_BASE or RING_SIZE), in one beat with every
       strobe and bit 31 set.
   * - The halt is set once every issued read has returned, and then the
       error record is written
     - No read is outstanding when an error record is issued.
   * - Later jobs write nothing after a failure, and fetching restarts only
       after the resume
     - No read or write address is issued after an error record until the
       record has its response and a resume has taken effect. After a failed
       record no write address is issued, and after a failed error record no
       address at all, until a resume written after that response.

STATUS.halted is not watched, so the monitor takes as the earliest cycle of
the halt the cycle after the last read or write that finished before the
error record was issued. A resume written from then on counts, even though
the engine may not yet have been halted when it arrived. Reads are not
checked after a failed record, because reads of the discarded jobs may still
be issued until the halt is set. The C reads of the next job, which must also
wait for the record's response, cannot be told from operand reads at the
ports, so the scoreboard checks them from the burst log with the job's
addresses.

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
together as common. The FP32 rounding module (``bmx_fp32_round``), which the
attention engine's score path also instantiates, is counted with the row
accumulate units, whose conversion stage holds it in the matrix engine. Every
other module that the two engines share is counted in the matrix engine's
unit of its name prefix. The target fails when a file of ``rtl/`` maps to a
unit that its engine does not report.

The cover points are every ``cover property`` in ``dv/checkers/`` and every
bin of the testbench's covergroups, counted from the coverage data because
``get_coverage()`` returns 0 in Verilator. A cover statement bound to several
instances is one point, hit if any instance reaches it. A point that is never
hit fails the target.

Exclusions are listed in ``dv/coverage_waivers.tsv``, one row each with its
kind, a file pattern, a pattern and the reason, and are applied by the report
step. No logic is removed for them. A ``lines`` row leaves out the line and
branch points whose source line matches its pattern. A ``cover`` row waives
one cover point, whose name (the label of a cover statement, or the path of a
covergroup bin) matches its pattern in full, and never a line or a branch.
The report lists every waived point with its reason, also when it was hit,
and fails when a ``cover`` row matches no point of the coverage data or more
than one. The matrix engine has no waived cover point.

One exclusion is in force. The entries of the generated K panel table
(``bmx_kp_table.v``, 400 points) are constants chosen by block shape, format
and transposes, written by ``scripts/gen_kp_table.py`` from the blocking rule,
so an entry is data rather than a branch of logic. The behavioural model of
the RAM wrappers needs no exclusion, and their macro branch is not compiled
for simulation.

The figures below come from the coverage report of one ``make test`` run,
which merges the unit testbenches and the regression and long lists (143
coverage files), on the design as it stands.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - Host interface
     - 325 of 332 (97.9%)
     - 207 of 211 (98.1%)
   * - Sequencer
     - 575 of 575 (100%)
     - 232 of 232 (100%)
   * - Address generators
     - 466 of 466 (100%)
     - 226 of 226 (100%)
   * - AXI master
     - 393 of 393 (100%)
     - 157 of 157 (100%)
   * - Scratchpad and feeders
     - 258 of 258 (100%)
     - 89 of 89 (100%)
   * - MAC array
     - 126 of 126 (100%)
     - 41 of 41 (100%)
   * - Row accumulate units
     - 495 of 495 (100%)
     - 178 of 179 (99.4%)
   * - Epilogue
     - 507 of 507 (100%)
     - 263 of 263 (100%)
   * - Common (FIFO, RAM wrappers, top level, K panel table less its entries)
     - 29 of 29 (100%)
     - 21 of 21 (100%)
   * - Total
     - 3,174 of 3,181 (99.8%)
     - 1,414 of 1,419 (99.6%)

All 243 cover points (the checkers' cover statements and the covergroup bins)
are hit. The points not reached are the branch for a failed write of an error
record and the default arm of the record state machine in ``bmx_host_comp``
(lines 197 and 278), the branch in which a record waits for ``rec_ready``
(line 269), one branch of the register write hold in ``bmx_host_regs`` (line
202), and one arm of the row select of ``bmx_racc_drain`` (line 305), which
depends on a parameter.
