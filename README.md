# Balsamroot-MXU

Balsamroot-MXU is a 1,024-MAC matrix engine for LLM inference. It computes
C = A×B (+C) for jobs that software queues as 64-byte descriptors in a ring in
memory, on INT8, FP8 (E4M3, E5M2) and MXFP4 operands with INT32 or FP32
accumulation. It is written in Verilog-2005 for one 450 MHz clock on ASAP7.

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

## Features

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

## Layout

| folder | contents |
|---|---|
| `rtl/` | Verilog-2005 sources, `bmx.f` file list, `include/bmx_defs.vh` |
| `dv/` | top-level testbench (`tb/`), bound assertion checkers (`checkers/`), unit testbenches (`unit/`), formal wrappers and sby files (`formal/`), scripts and test lists (`tests/cases/`) |
| `doc/` | interface specification, microarchitecture, verification, test plan, mutants, design review |
| `sw/` | C register header `bmx_regs.h` |
| `syn/` | elaboration, OpenROAD flow config and SDC, placement and synthesis scripts |
| `model/` | Murphi models of the ownership and ordering protocol |
| `scripts/` | generator of the Kp table, mutant draw and runner, coverage report |

## Running

The test command, which CI runs through `.ci/run`, is

```
make lint elab test coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on the full design and on the
array at 4 × 4, and fails when a file in `rtl/` or `dv/checkers/` differs from
the output of `verible-verilog-format` with the flags in the Makefile (`make
format` rewrites them). `make elab` reads the whole design into Yosys and
checks it for latches, combinational loops, undriven and multiply driven nets.
`make test` runs the unit testbenches of the AXI master, the MAC array and the
row accumulate units, then the top-level regression, with random initial state
and the bound assertion checkers on. Each top-level job is checked byte for
byte against the reference model and again in float64 with NumPy and
ml-dtypes. The tests of the known-issues list (`dv/tests/cases/known.list`)
run first and are reported without failing the target. Every testbench is
built with coverage counters, and `make coverage` reports line and branch
coverage of `rtl/` per unit and the cover points from what `make test` left.
`make formal` runs the SymbiYosys proofs (Verification, Formal proofs). `make
mutants` applies each row of `dv/tests/cases/mutants.tsv` to a copy of the
design and runs its test (Mutation testing).

Outside CI, `make test-perf` runs the utilization measurements, `make model`
runs the two Murphi models (Debian package `rumur`, which the model script
installs), `make place UNIT=<unit>` runs one unit through the OpenROAD flow's
placement on ASAP7, and `make synth` synthesizes the full-size design
hierarchically (both need `FLOW_HOME`, see Physical design and timing). The tools are Verilator 5.052, slang 11, Verible, Yosys 0.69
with eqy, SymbiYosys and abc, ccache (Debian package, which `.ci/run`
installs) and Python 3 with NumPy and ml-dtypes. A full `.ci/run` took
1,856 s on an 8-core machine (lint 56 s, elab 60 s, test 1,050 s, coverage
7 s, formal 53 s, mutants 630 s).

## Measured results

Each figure comes from one run of the named target on the design as it
stands. Cycle counts and utilization use 200-cycle reads and 50-cycle write
responses unless the row says otherwise and are counted from the RING_TAIL
write.

| measurement | target | result | make target (test) |
|---|---|---|---|
| 32×32×32 INT8, dense layouts, INT32 out, to irq | ≤ 900 cycles | 863 cycles | `make test` (`latency`) |
| INT8, M = N = 512, K = 1,024, BF16 out, to the last irq | ≥ 85% MAC utilization | 98.8% | `make test-perf` (`utilization_bf16`) |
| E4M3, same shape, BF16 out | ≥ 85% | 98.8% | `make test-perf` (`utilization_e4m3`) |
| MXFP4, B transposed, same shape, BF16 out, 10% random stalls on every AXI channel | ≥ 80% | 99.1% | `make test-perf` (`utilization_mxfp4`) |
| INT8, same shape, INT32 out | | 98.8% | `make test-perf` (`utilization`) |
| E4M3, same shape, column scale and bias, BF16 out | | 98.8% | `make test-perf` (`utilization_e4m3_vectors`) |
| INT8, same shape, BF16 out, 200-cycle write responses | | 98.6% | `make test-perf` (`utilization_write_slow`) |
| Line and branch coverage of `rtl/`, every unit (Kp table entries excluded) | ≥ 90% each | lowest unit: host, 97.9% of lines, 98.1% of branches; total 99.8% and 99.6% | `make coverage` |
| Cover points (checker cover statements and covergroup bins) | every one hit | 241 of 241 | `make coverage` |
| SymbiYosys proofs, 8 tasks (4 unbounded, 4 bounded at 10 to 20 cycles) | every task PASS | 8 of 8 PASS in 61 s | `make formal` |
| Mutants, 30 rows | every one killed or proved equivalent, at most two waived | 28 killed, 1 proved equivalent (eqy), 1 waived | `make mutants` |
| Murphi message model | no error | 2,345 states, no error, in under a second | `make model` |
| Murphi sequencer pipeline model, two jobs of one tile, the second with C input and no fence | no error, no deadlock, within 5 minutes | 127,321 states (41,811 of them cycle states), no error, progress holds as a liveness property, in 51 s (`make model` 92 s in all) at a load average of 12 | `make model` |
| Full-size synthesis before placement, slow corner, 2,222 ps | finishes and is timed at full size | 2,641,641 cells, 97 macros; worst setup slack −498 ps on 20 endpoints from input ports, +995 ps in the array | `make synth` |
| Worst setup slack after placement, slow corner, 2,222 ps | ≥ 0 ps | host +162, sequencer +180, address generators +193, AXI master +249, scratchpad +168, epilogue +169, one row unit +589, 8 row units +185, 4 × 4 array +753 ps | `make place UNIT=<unit>` |
| Routed unit: router violations, and worst setup and hold slack at the slow (WC) and fast (BC) corners after routing | 0 violations, every slack ≥ 0 ps | sequencer: 0 violations, setup +50 (WC) and +600 (BC), hold +32 (WC) and +5 (BC); one row unit: 0 violations, setup +377 (WC) and +752 (BC), hold −3 (WC) and +2 (BC); both routed netlists pass the reset check from X and `int8_32`; other units not routed | `make pnr UNIT=<unit>` |

## Known issues

- Every unit meets 2,222 ps at the slow corner after `make place
  UNIT=<unit>`, the array at 4 × 4 and the row accumulate units at eight
  rows, but only after placement, with an ideal clock. Hold before clock tree
  synthesis fails in the AXI master (−26 ps), the epilogue (−12 ps, scale and
  bias RAM pins driven from `rw_data`) and the eight row units (−1 ps,
  accumulator RAM pins driven from `collect_reg`), because the RAM macros ask
  50 ps of hold. These runs used a minimum port delay of 0 ps, before the
  150 ps hold split of the port budget. The flow repairs hold after clock
  tree synthesis, which `make place` does not run. The scratchpad's global
  placement did not reach its congestion target and 161 of its pins exceed
  the maximum slew after detailed placement, so its routing is a risk. The figures and paths are in
  Physical design and timing, Placement results.
- `make synth` synthesizes and times the full-size design before placement
  (2,641,641 cells and 97 macros, 20 minutes, 7.7 GiB in OpenSTA). It fails
  by up to −498 ps on 20 endpoints, all on paths from input ports of the AXI
  master and the host through gates that also take the unbuffered reset net,
  whose slew OpenSTA passes on. These figures are not the timing result,
  which is the placed figure of each unit (Physical design and timing,
  Full-size synthesis).
- `make pnr` has routed the sequencer, which meets every check, and one row
  unit, which fails on hold at the slow corner (−3 ps). The host, the address
  generators, the AXI master, the scratchpad, the epilogue, the eight row
  units and the array have not been routed, because a routed run takes 45 to
  77 minutes for the two smallest units on this machine.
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
- A job with column scale or bias holds the first drain of every block until
  the previous block has left the epilogue and the new vectors have arrived,
  because there is one vector buffer. At M = N = 512 and K = 1,024 the wait
  is hidden behind compute, and shapes with one K panel per block have not
  been measured.
- A stream of short-K jobs waits on tile slots, because the C gate holds a
  job's drains until the previous job's record is back. Its throughput has
  not been measured.
- The descriptor prefetch holds four descriptors besides the four jobs
  inside, so up to eight entries past RING_HEAD can be read.
- The first and last K step and the first drain word in the latency budget
  of the Microarchitecture page come from two traces taken before the load
  side and the write side were joined. The port handshakes and the total
  (863 cycles) were traced on the joined design.
- Mutant row 14 is waived, with its reason on the mutants page: eqy cannot
  show that the changed count is never used while every job is poisoned.
