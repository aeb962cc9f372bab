# Balsamroot-MXU

Balsamroot-MXU holds two accelerator blocks for LLM inference, each with its
own top, register port, descriptor ring, AXI4 master and interrupt, and each
usable alone. Both are written in Verilog-2005 for one 450 MHz clock on
ASAP7 and share the AXI master, the FIFO and RAM wrappers, the ring and
completion modules of the host interface and the FP32 arithmetic.

- The matrix engine (`bmx_top`) is a 1,024-MAC engine. It computes
  C = A×B (+C) for jobs that software queues as 64-byte descriptors, on INT8,
  FP8 (E4M3, E5M2) and MXFP4 operands with INT32 or FP32 accumulation.
- The attention engine (`bmx_att_top`) computes decode-time attention over a
  paged key-value cache for jobs queued as 128-byte descriptors. It is at
  version 0.1 (ID register 0x42410001): every feature of its specification
  is built and tested at the top level and its read-port targets are met,
  while the latency target, part of its coverage and proofs, and its layout
  are open (Known issues).

## Matrix engine

```
              AXI4-Lite                                   irq
                  |                                        ^
           +------v---------------------------------------+-------+
           |  bmx_host: registers, descriptor prefetch and checks, |
           |  completion records, halt and resume                  |
           +------+------------------------------------------^----+
                  | jobs                               dones |
           +------v-----------------------------------------+-----+
           |  bmx_seq: blocks, K panels, tiles, half and slot      |
           |  ownership, C gate, fence, poison and flush           |
           +--+--------------+-----------------+-------------+----+
        loads |     compute  |           drain |      stores |
     +--------v--+   +-------v---------+  +----v------+  +---v-----+
     | bmx_agen  |   | bmx_spad        |  | bmx_racc  |  | bmx_agen|
     | addresses |   | 16 banks, skew, |  | 32 row    |  | C rows  |
     +-----+-----+   | unpack, scales  |  | units     |  +---+-----+
           |         +--+-----------+--+  +-^----+----+      |
           |            | A, B lanes|       | sums |         |
           |         +--v-----------v--+    |      | words   |
           |         | bmx_array 32x32 +----+   +--v------+  |
           |         +-----------------+        | bmx_epi |<-+
           |                                    +----+----+
     +-----v------------------------------------------v------------+
     |  bmx_axi: 16 read IDs, realignment, write buffer, records    |
     +-----------------------------+-------------------------------+
                                   | AXI4, 256 bits
```

### Features

- 32×32 output-stationary MAC array with exact products and 54-bit group sums
  in carry-save form, one K step per cycle
- INT8 with INT32 accumulation, E4M3, E5M2 and MXFP4 with FP32 accumulation
  (one rounding of each scaled group sum, one rounding per addition)
- 128 KiB scratchpad of 16 single-port banks in two halves, double-buffered
  A and B panels, bank-skewed placement, transposed operands reordered in the
  skew buffers
- 64 KiB accumulator of 32 single-port macros with fixed-phase
  read-modify-write and a paired drain
- Epilogue with C input, per-column FP32 scale and bias, ReLU and conversion
  to FP32, INT32, BF16, E4M3 and INT8 with round to nearest even and
  saturation
- Two load walkers that issue one read request per cycle, coalescing
  contiguous rows into runs of up to 16 beats
- AXI4 master with 16 read IDs and 64 read bursts in flight, per-ID
  realignment, 4 KiB splitting, 8 write bursts in flight fed by beats that
  stream from the epilogue into one write buffer, exact byte strobes and a
  separate completion record path
- Descriptor ring with four-deep prefetch, validation, completion records in
  ring order, interrupts, error halt and resume

## Attention engine

```
         AXI4-Lite                                              irq
             |                                                   ^
   +---------v---------------------------------------------------+--+
   | bmx_att_host: registers, ring, prefetch, check, records         |
   +---------+---------------------------------------------^--------+
             | jobs                                  dones |
   +---------v---------------------------------------------+--------+
   | bmx_att_seq: two contexts, tags, write gate, fence, poison     |
   +--+------------------------------------------------------+------+
      | start                                                |
   +--v-----------+   +----------+   +-----------+   +--------v-+
   | bmx_att_walk |   | bmx_att_ |   | bmx_att_  |   | bmx_att_ |
   | table, pages,|   | qk       |-->| softmax   |-->| pv       |
   | Q, K, V,     |   | 8 lanes  | s | m, l, exp2| P | acc      |
   | append reads |   +----^-----+   +-----+-----+   +--^----+--+
   +--+-----------+        | K             | m, l       | V    | acc
      |              +-----+---------------|------------+-+    |
      |              | bmx_att_kv: K and V rings, align  |     |
      |              +-----------------------------------+     |
      |                            +---------------------------v--+
      | reads                      | bmx_att_out: 1/l, O, stats,  |
      |                            | appended rows, write stream  |
   +--v----------------------------+---------------+--------------+
   | bmx_axi: 16 read IDs x 8 bursts, realignment, write buffer    |
   +-------------------------------+-------------------------------+
                                   | AXI4, 256 bits
```

### Features

- One KV head of one sequence per job: R = G·T query rows up to 16, head
  dimension 64, 128 or 256, pages of 16 to 256 tokens at any 32-byte
  aligned address through a block table of 32-bit page numbers, a slice
  [S, S + L) of the sequence, causal masks, normalized output in FP32 or
  BF16, and partial mode with (m, l) per row for merging slices
- BF16, E4M3 and E5M2 caches converted to block floating point: exact
  integer dot products of 8 rows × 16 dimensions per cycle, scores rounded
  twice to FP32, an online softmax with a table exp2, block sums of P·V
  rounded once, FP32 accumulators with the correction factor, and a
  table-seeded reciprocal with two Newton steps, all bit-exact to the
  specification
- Walker that reads only the slice, K one block ahead of V, coalesces
  contiguous rows into runs of up to 16 beats and forms each page address
  with a pipelined 32 × 32 multiply and a 2^48 check
- K and V rings of 32 KiB, each four single-port banks that take one written
  and one read beat per cycle, with exponent tracking as beats arrive
- Two contexts, so that the loads of one job overlap the compute of the
  previous one, and a write gate that holds a job's writes until the
  previous record has come back without error
- The matrix engine's host interface: 128-byte descriptors with four-deep
  prefetch, validation, completion records in ring order, interrupts, error
  halt and resume

## Layout

| folder | contents |
|---|---|
| `rtl/` | Verilog-2005 sources, file lists `bmx.f` (matrix engine) and `bmx_att.f` (attention engine), `include/bmx_defs.vh` and `include/bmx_att_defs.vh` |
| `dv/` | matrix testbench (`tb/`), attention testbench (`att/`), bound assertion checkers of both (`checkers/`), unit testbenches (`unit/`), formal wrappers and sby files (`formal/`), scripts and test lists (`tests/cases/`) |
| `doc/` | matrix engine: interface specification, microarchitecture, verification, test plan, mutants; attention engine: interface, microarchitecture, verification (`att_*.rst`); design review of both |
| `sw/` | C register headers `bmx_regs.h` and `bmx_att_regs.h` |
| `syn/` | elaboration, OpenROAD flow config and SDC, placement and synthesis scripts |
| `model/` | Murphi models of both ordering protocols |
| `scripts/` | generators of the Kp table and of the attention exp2 and reciprocal tables, mutant draw and runner, coverage report |

## Running

The test command, which CI runs through `.ci/run`, is

```
make lint elab test coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on both engines and on the
array at 4 × 4, and fails when a file in `rtl/` or `dv/checkers/` differs from
the output of `verible-verilog-format` with the flags in the Makefile (`make
format` rewrites them). `make elab` reads each engine into Yosys and checks
it for latches, combinational loops, undriven and multiply driven nets.
`make test` runs the unit testbenches of the AXI master, the MAC array, the
row accumulate units and the attention engine's softmax and value units beside
the top-level regressions of the two engines, with
random initial state and the bound assertion checkers on. Each top-level job
is checked byte for byte against the engine's reference model and again in
float64 with NumPy and ml-dtypes. The tests of the known-issues lists
(`dv/tests/cases/known.list` and `att_known.list`) run first and are reported
without failing the target, and the long lists start before the regression
lists, the matrix one with its longest test first. Of the `TEST_JOBS` simulation slots the attention
regression takes one (`ATT_TEST_JOBS`) and the matrix regression the rest.

Every testbench is built with coverage counters, and `make coverage` reports
line and branch coverage per unit and the cover points of each engine from
what `make test` left, rerunning any test of either regression whose counts
are missing. The matrix engine's figures come from its unit testbenches and
regression and cover the modules it shares with the attention engine. The
attention engine's figures cover `rtl/bmx_att_*.v` from the attention
regression, with the cover statements of `dv/checkers/bmx_att_*_checker.sv`
and the covergroup bins of `dv/att/att_coverage.svh`. A failed run's counts
are left out, and every exclusion is listed with its reason in
`dv/coverage_waivers.tsv`, cover points one by one. The target fails when a
unit of either engine has no counts or is below 90% of its lines or branches,
when a cover point that is not waived is not hit, and when a file of `rtl/`
belongs to no unit that the report lists. The lines and branches not reached
are listed in `build/coverage_missed.txt`.
`make formal` runs the SymbiYosys proofs of both engines (Verification and
Attention engine verification, Formal proofs), and reports the tasks of the
known-issues list `dv/formal/bmx_att_known.list` without failing. `make
mutants` applies each row of `dv/tests/cases/mutants.tsv` and
`att_mutants.tsv` to a copy of the design and runs its test (Mutation
testing).

`.ci/run` starts `make lint`, `make elab` and `make formal` beside `make
test` with `nice -n 5`, followed by `make coverage`. It also starts `make
mutants` at once with `nice -n 10`, so that the mutant builds take the cores
that the regressions leave idle. Within `make test` the unit testbenches and
the attention regression run with `nice -n 5` as well. The matrix long list
starts with the poison sweep, whose 180 error points run as six tests of 30
points (`poison_sweep_1` to `poison_sweep_6`). A point keeps its response,
shape and skip from its place in the whole sweep, so the six parts run the
same points as one test would. The mutant runner reads the testbench from the
repository and only the design from the mutated copy, so that with ccache a
top-level row compiles again only the object group that holds the changed
design code. Each target writes its own log under `build/ci/`, and the logs
are printed at the end with each target's time and status. The run fails if
any target fails.

The last `.ci/run` on a clean clone ran on the 8-core machine beside one
OpenROAD detailed routing run (two threads, 11 to 12 GB) and took 2,886 s.
Lint (688 s), elab (726 s), test (2,179 s, every unit testbench and the 103
matrix and 72 attention regression and long tests passing, with only the
known `att_latency` failure), coverage (11 s, both engines met) and mutants
(2,886 s, 60 of 60 killed, proved equivalent or waived) passed. Formal
failed, because `bmx_att_out_gate` reached the 1,800 s limit at that load.
`make formal` alone on a clean clone of the same design, with the walker's
order proof racing three engines, then passed 20 of 20 tasks in 302 s. The
whole run has not been timed on a quiet machine.

A hung attention mutant could cost more than its build, because the
unoptimized mutant build simulates about 2,200 cycles per CPU second (the
regression's `-O1` build about 7,800) and the tests wait up to 2,000,000
cycles for a completion. Both testbenches share the idle watchdog, and the
mutant runner gives every row `+IDLE_CYCLES=20000`, so a hang ends after
20,000 cycles without a transfer.

Outside CI, `make test-perf` and `make test-att-perf` run the utilization
and read-port measurements, `make model` runs the three Murphi models
(Debian package `rumur`, which the model script installs), `make place
UNIT=<unit>` runs one unit through the OpenROAD flow's placement on ASAP7,
`make pnr UNIT=<unit>` runs it to the end of the flow with the routed
checks, and `make synth` synthesizes the full-size matrix engine
hierarchically (all three need `FLOW_HOME`, see Physical design and timing).
Layout runs unit by unit from one config and SDC, because the matrix engine
is far past 40,000 cells: every unit at full size except the MAC array, laid
out at 4 × 4 with its cell, and the row accumulate units, laid out at eight
rows and as one row unit with its macro. The tools are Verilator 5.052,
slang 11, Verible, Yosys 0.69 with eqy, SymbiYosys and abc, ccache (Debian
package, which `.ci/run` installs) and Python 3 with NumPy and ml-dtypes.

## Measured results

Each figure comes from one run of the named target on the design as it
stands.

### Matrix engine

 Cycle counts and utilization use 200-cycle reads and 50-cycle write
responses unless the row says otherwise and are counted from the RING_TAIL
write.

| measurement | target | result | make target (test) |
|---|---|---|---|
| 32×32×32 INT8, dense layouts, INT32 out, to irq | ≤ 900 cycles | 863 cycles at 32-byte aligned bases, 865 at unaligned bases | `make test` (`latency`) |
| INT8, M = N = 512, K = 1,024, BF16 out, to the last irq | ≥ 85% MAC utilization | 98.8% | `make test-perf` (`utilization_bf16`) |
| E4M3, same shape, BF16 out | ≥ 85% | 98.8% | `make test-perf` (`utilization_e4m3`) |
| MXFP4, B transposed, same shape, BF16 out, 10% random stalls on every AXI channel | ≥ 80% | 99.1% | `make test-perf` (`utilization_mxfp4`) |
| INT8, same shape, INT32 out | | 98.8% | `make test-perf` (`utilization`) |
| E4M3, same shape, column scale and bias, BF16 out | | 98.8% | `make test-perf` (`utilization_e4m3_vectors`) |
| INT8, same shape, BF16 out, 200-cycle write responses | | 98.6% | `make test-perf` (`utilization_write_slow`) |
| 64 INT8 jobs of 128 × 128 × 64, INT32 out, queued at once | | 44.7% | `make test-perf` (`utilization_short_k`) |
| E4M3, M = N = 512, K = 256 (one K panel per block), column scale and bias, BF16 out | | 95.2% | `make test-perf` (`utilization_e4m3_vectors_k256`) |
| Line and branch coverage of `rtl/`, every unit (Kp table entries excluded) | ≥ 90% each | lowest unit: host, 97.9% of lines, 98.1% of branches; total 99.8% and 99.6% | `make coverage` |
| Cover points (checker cover statements and covergroup bins) | every one hit | 243 of 243 | `make coverage` |
| SymbiYosys proofs, 8 tasks (4 unbounded, 4 bounded at 10 to 20 cycles) | every task PASS | 8 of 8 PASS in a `make formal` run of both engines on a quiet machine (20 of 20 in 302 s) | `make formal` |
| Mutants, 30 rows | every one killed or proved equivalent, at most two waived | 28 killed, 1 proved equivalent (eqy), 1 waived | `make mutants` |
| Murphi message model | no error | 2,345 states, no error, in under a second | `make model` |
| Murphi sequencer pipeline model, two jobs of one tile, the second with C input and no fence | no error, no deadlock, within 5 minutes | 127,321 states (41,811 of them cycle states), no error, progress holds as a liveness property, in 51 s (`make model` 92 s in all) at a load average of 12 | `make model` |
| Full-size synthesis before placement, slow corner, 2,222 ps | finishes and is timed at full size | 2,648,962 cells, 97 macros; worst setup slack −344 ps on 9 endpoints from an input port of the host, +995 ps in the array | `make synth` |
| Worst setup slack after placement, slow corner, 2,222 ps | ≥ 0 ps | host +137, sequencer +171, address generators +181, AXI master +162, scratchpad +168, epilogue +142, one row unit +616, 8 row units +239, 4 × 4 array +753 ps | `make place UNIT=<unit>` |
| Routed unit: router violations, and worst setup and hold slack at the slow (WC) and fast (BC) corners after routing | 0 violations, every slack ≥ 0 ps | sequencer setup +170 (WC) and +682 (BC), hold +38 and +17; one row unit setup +581 and +865, hold +39 and +5; both with 0 router, slew, capacitance and fanout violations, reset check and `int8_32` pass; the other seven units not yet routed (Physical design and timing, Routing results) | `make pnr UNIT=<unit>` |

### Attention engine

Read-port figures count the cycles with an R handshake, from the cycle the
RING_TAIL write is accepted to the first cycle with `irq` high after the last
record's write response, with 200-cycle reads and 50-cycle write responses.

| measurement | target | result | make target (test) |
|---|---|---|---|
| Decode, L = 4,096, R = 8, D = 128, E4M3, P = 16, pages at random | read port busy ≥ 85% | 95.3% | `make test-att-perf` (`att_decode_e4m3_perf`) |
| The same with a BF16 cache and R = 16 (G = 8, T = 2, causal) | ≥ 85% | 96.5% | `make test-att-perf` (`att_decode_bf16_r16_perf`) |
| 32 jobs of L = 512 for different sequences, R = 8, D = 128, E4M3, 10% random ready deassertion on every channel | ≥ 80% | 88.1% | `make test-att-perf` (`att_batch_perf`) |
| Decode, L = 4,096, R = 8, D = 128, BF16 cache | | 98.1% | `make test-att-perf` (`att_decode_bf16_perf`) |
| Decode, L = 4,096, R = 8, D = 64, E4M3, P = 16, vLLM layout with eight heads in each token slot (2-beat rows), review case A6 | | 93.4% | `make test-att-perf` (`att_vllm_d64_perf`) |
| L = 64, R = 8, D = 128, E4M3, BF16 out, to irq | ≤ 1,800 cycles | 1,901 cycles (missed) | `make test` (`att_latency`, known-issues list) |
| Line and branch coverage of `rtl/bmx_att_*.v`, every unit (exp2 and reciprocal table entries excluded), from the regression and long lists | ≥ 90% each | lowest unit: output, 98.8% of lines, 97.1% of branches; total 99.8% and 99.3% | `make coverage` |
| Attention cover points (checker cover statements and covergroup bins) | every one hit | 239 of 249, the other 10 waived by name (Known issues) | `make coverage` |
| Attention mutants, 30 rows | every one killed or proved equivalent, at most two waived | 29 killed, 1 waived (row 30, reason on the mutants page) | `make mutants` |
| Ordering model, three jobs on one page, 864 job shapes | no error, no deadlock, within 5 minutes | 2,478,012 states, no error, liveness holds, in 82 s; finds the deadlock of review case A2 with the last-V rule removed | `make model` |
| SymbiYosys proofs, 12 tasks (4 unbounded, 8 bounded at 16 to 24 cycles) | every task PASS | 12 of 12 PASS in the same run, the longest `bmx_att_out_gate` 301 s and `bmx_att_walk_addr` 138 s | `make formal` |

## Known issues

### Matrix engine

- Every unit meets 2,222 ps at the slow corner after `make place
  UNIT=<unit>`, the array at 4 × 4 and the row accumulate units at eight
  rows, but only after placement, with an ideal clock. Hold before clock tree
  synthesis fails at RAM macro pins, which ask 50 ps of hold, in the AXI
  master (−26 ps), the epilogue (−19 ps), the row unit (−7 ps) and the eight
  row units (−1 ps). The flow repairs hold after clock tree synthesis, which
  `make place` does not run. The scratchpad's global placement did not reach
  its congestion target and 161 of its pins exceed the maximum slew after
  detailed placement, so its routing is a risk. The figures and paths are in
  Physical design and timing, Placement results.
- `make synth` synthesizes and times the full-size design before placement
  (2,648,962 cells and 97 macros, 19 minutes, 7.9 GiB in OpenSTA). It fails
  by up to −344 ps on 9 endpoints, all on paths from `s_axil_awvalid` into
  the host's descriptor fetch, the worst through a gate that also takes the
  unbuffered reset net, whose slew OpenSTA passes on. These figures are not
  the timing result, which is the placed figure of each unit (Physical
  design and timing, Full-size synthesis).
- Release 1.0 waits for `make pnr` on every unit. The sequencer and one row
  unit pass every check on the current RTL (Physical design and timing,
  Routing results). The host (+62 ps), the address generators (+195 ps)
  and the 4 × 4 array (+685 ps) passed global routing and were stopped in
  detailed routing with thousands of violations left after the first
  iteration, the eight row units passed clock tree synthesis and were
  stopped in global routing, and the scratchpad was stopped in global
  placement, each by hand for time or memory. The AXI master and the
  epilogue have not been through `make pnr` on the current RTL. The
  scratchpad, the epilogue, the AXI master and the eight row units are past
  60,000 cells and may have to be laid out by their submodules. The routed 4 × 4 array
  and eight row units run in their unit testbenches at the laid-out size,
  because they cannot replace their units in the full-size top.
- The sequencer, the AXI master and the drain are proved only to a bounded
  depth (20 cycles, 12 for reads and 10 for writes, and 14), because abc pdr
  did not converge on them. The AXI write proof leaves out dropped bursts
  (`wq_drop`) and headers that follow their beats.
- The sequencer pipeline model holds two jobs of one block of one tile each
  and no fence, so jobs of several tiles, rows or blocks are checked only in
  the message model and the fence only in the formal proof and the
  top-level tests.
- The poison tests place a poison in the cycle of a write header handshake
  (design review row 15) in only 6 of their 300 points, because they time the
  error from a transfer at the ports and neither that handshake nor the
  poison latency can be seen there. A beat waiting for a full write buffer
  (row 16) is reached 50 times. Every point passed.
- A stream of short-K jobs runs at 44.7% MAC utilization (64 jobs of
  128 × 128 × 64 with INT32 output), and no change to the engine can bring
  it to 70%: each job computes for 1,024 cycles but writes 2,048 beats of C,
  so the 256-bit write port caps it at 50%. Between jobs the write port also
  idles about 155 cycles, waiting for the last write response and the
  record's round trip, which the error rule needs, and for the drain
  pipeline to refill.
- The descriptor prefetch holds four descriptors besides the four jobs
  inside, and RING_HEAD moves only when the head job's record has its
  response, so entries up to RING_HEAD + 8 can be read.
- Mutant row 14 is waived, with its reason on the mutants page. It changes
  the count of good records owed only at a flush without an abort, where the
  count is already zero, or while an abort is held and every job is
  poisoned. No test can tell it apart and eqy cannot prove it. A SymbiYosys
  miter that `make mutants` runs for the row proves the argument, with two
  assumptions on the AXI master's write side that rest on reading its RTL.
- After a descriptor read error the host starts no new descriptor read, but
  up to three descriptor reads that the AXI master already holds are still
  issued, possibly late, because host reads carry no job tag that the
  master could drop them by (Interface specification, Errors).
- The halt after a completion record write error comes 11 to 367 cycles
  after the last AXI handshake (Interface specification, Errors). The
  figures come from the design's pipeline and a probe run outside the
  regression, and no test of the regression checks them.
- A variant of `poison_aw_read` with C at an unaligned base, run outside the
  regression, stopped at its fourth point with no completion within
  200,000 cycles, on the design before and after the change for unaligned
  C rows. It has not been analysed, and the test's held error response may
  wait for a write address that is never issued.

### Attention engine

- The L = 64 job takes 1,901 cycles to the interrupt against the
  specification's 1,800 (`att_latency`, in the known-issues list). The
  score unit starts 303 cycles after the first K beat, because the K and V
  reads return interleaved and the first block completes late, and from
  then on the score and value units run without a gap. The back end takes
  406 cycles from the last score to the interrupt (Attention engine
  microarchitecture, Latency budget).
- The split of the softmax unit into four stage modules has no complete
  equivalence proof against the unsplit unit. Yosys proved 36,737 of 38,273
  `$equiv` cells, and the induction over the rest (the words of the row
  maximum and its copies) was stopped without a result (Attention engine
  microarchitecture, Softmax unit).
- AXI error responses are tested at the top level with SLVERR and DECERR
  on one access of each read source and each write (codes 0x10 to 0x1A and
  the fatal 0xFF, `att_error_*` and `att_rollback_*`), the page check past
  2^48 (0x16, `att_error_page`) and review case A3 (`att_a3`), each test on
  one seed. Only one access fails per round.
- The ring buffer commits a written beat within 4 cycles, which the walker's
  announcement of a block relies on. This is proved only to 20 cycles from
  reset and with at most four read requests interleaved beat by beat
  (`bmx_att_kv_k`, `bmx_att_kv_v`), because abc pdr did not converge on it.
  With more requests interleaved it rests on the unit's bound checker and its
  runs.
- Of the walker's proofs only the bounded own-append task reaches the top of
  the position space (positions from 2^20 − 48). The unbounded order task
  and the ring and row address tasks count positions from 0, because with
  the top of the space in scope abc pdr did not finish the order task within
  the 1,800 s limit in one run on a loaded machine and the row address proof
  became too slow for `make formal`.
- The attention engine's proofs of the output unit and the walker are bounded
  (20 cycles for the output unit, 16 for the walker's rings and row
  addresses, 24 for the hold of a block on its own job's appends), because
  abc pdr did not converge on them (it was not tried on the row addresses).
  The walker's bounded tasks reach only the
  first requests of a job. The fence inside the walker is proved unbounded
  for two jobs. The hold of K and V reads on earlier jobs' appends has no
  proof in `make formal`, because abc pdr proved it in one 15-minute run and
  did not decide it in another of 13 minutes, so it rests on the walker's
  checker. The 4 KB split is made in the AXI
  master, whose proof does not cover it, and its checker asserts only that
  no read burst crosses a 4 KB boundary.
- Beside other work, four attention proof tasks (`bmx_att_out_gate`,
  `bmx_att_kv_k`, `bmx_att_kv_v`, `bmx_att_seq`) took 1,240 s to more than
  1,800 s in `.ci/run`, against 69 to 301 s on a quiet machine, so `make
  formal` can fail on `run_formal.sh`'s limit of 1,800 s per task when the
  machine is loaded. abc pdr's time on `bmx_att_walk_order_prove` varies
  from seconds to over 20 minutes between runs of the same model, which
  three racing copies of the engine cover (Attention engine verification,
  Formal proofs).
- 10 of the attention engine's 249 cover points are not hit by its
  regression and long lists: the K read error bin of the error covergroup,
  and checker covers of the KV buffer (a beat committed at its last allowed
  cycle, a read forwarded from the write pool of either ring, three beats in
  either pool), of the output unit (a dropped write and a drop opened) and
  of the sequencer (four tags in use, two errors in one cycle). Each is
  waived by name with its reason in `dv/coverage_waivers.tsv`, and no test
  aims at them. The K read error bin is out of reach because the testbench
  names a read K only on rows that an append rewrites. Lines and branches
  meet 90% in every unit.
- Attention mutant row 30 (the page span's carry-save term) is waived, because
  no test reaches the case that tells it apart (Mutation testing).
- Of the attention units only the sequencer has passed `make pnr` (Physical
  design and timing, Attention units), with WC setup +169 ps and hold
  +32 ps, BC setup +699 ps and hold +13 ps, 0 router violations, the reset
  check and `att_single_bf16_r8` on its routed netlist. The others have been neither placed
  nor routed, and the full attention engine has not been synthesized and
  timed with `make synth SYNTH_TOP=bmx_att_top`.
