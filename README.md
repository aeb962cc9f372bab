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
- AXI4 master with 16 read IDs and 64 read bursts in flight, per-ID
  realignment, 4 KiB splitting, 8 write bursts in flight, exact byte strobes
  and a separate completion record path
- Descriptor ring with four-deep prefetch, validation, completion records in
  ring order, interrupts, error halt and resume

## Layout

| folder | contents |
|---|---|
| `rtl/` | Verilog-2005 sources, `bmx.f` file list, `include/bmx_defs.vh` |
| `dv/` | top-level testbench (`tb/`), bound assertion checkers (`checkers/`), unit testbenches (`unit/`), scripts and test lists (`tests/cases/`) |
| `doc/` | interface specification, microarchitecture, test plan, design review |
| `sw/` | C register header `bmx_regs.h` |
| `syn/` | elaboration and synthesis scripts |
| `model/` | Murphi models of the ownership and ordering protocol |
| `scripts/` | generator of the Kp table, mutant draw and runner |

## Running

The test command, which CI runs through `.ci/run`, is

```
make lint elab test mutants
```

`make lint` runs Verilator `-Wall` and slang on the full design and on the
array at 4 × 4, and fails when a file in `rtl/` or `dv/checkers/` differs from
the output of `verible-verilog-format` with the flags in the Makefile
(`make format` rewrites them). `make elab` reads the whole design into Yosys and checks it
for latches, combinational loops, undriven and multiply driven nets.
`make test` runs the unit testbenches of the AXI master, the MAC array and the
row accumulate units, then the top-level regression, with random initial
state and the bound assertion checkers on. Each top-level job is checked byte
for byte against the reference model and again in float64 with NumPy and
ml-dtypes. `make mutants` runs the mutant rows of the units whose share is
complete (see doc/mutants.rst).

Outside CI, `make test-perf` runs the utilization measurements, `make model`
runs the two Murphi models (Debian package `rumur`), `make mutants-all` runs
all 30 mutants, `make place UNIT=<unit>` runs one unit through the OpenROAD
flow's placement on ASAP7 and `make synth` synthesizes the full-size design
hierarchically and times it with OpenSTA (both need `FLOW_HOME`, see
syn/README.rst). The tools are Verilator 5.052, slang 11, Yosys 0.69 and Python 3
with NumPy and ml-dtypes.

## Measured results

Every figure below comes from one run of the named test on the design as it
stands, with 200-cycle reads and 50-cycle write responses, counted from the
RING_TAIL write.

| measurement | target | result | make target (test) |
|---|---|---|---|
| 32×32×32 INT8, dense layouts, INT32 out, to irq | ≤ 900 cycles | 942 cycles, missed | `make test` (`latency`, known-issues list) |
| INT8, M = N = 512, K = 1,024, BF16 out, to the last irq | ≥ 85% MAC utilization | 98.8% | `make test-perf` (`utilization_bf16`) |
| E4M3, same shape, BF16 out | ≥ 85% | 98.8% | `make test-perf` (`utilization_e4m3`) |
| MXFP4, B transposed, same shape, BF16 out, 10% random stalls on every AXI channel | ≥ 80% | 99.1% | `make test-perf` (`utilization_mxfp4`) |
| INT8, same shape, INT32 out | | 98.7% | `make test-perf` (`utilization`) |
| Murphi message model | no error | 2,886 states, no error | `make model` |
| Murphi sequencer pipeline model | no error | 53,686 states, no error (safety only) | `make model` |
| Mutants | every one killed or proved equivalent | 19 killed, 1 equivalent (not yet proved), 10 survive | `make mutants-all` |

## Known issues

- The 32×32×32 latency target is missed at 942 cycles, after two attempts.
  The load walker takes one panel row per cycle and issues a coalesced read
  only when the run closes, and walks B after A (about 60 cycles). The
  epilogue hands a burst to the AXI master only once all of its beats are
  staged (about 18 cycles a burst). The descriptor check and the longer
  epilogue pipeline add the rest.
- Timing is not closed. After `make place UNIT=<unit>` at the slow corner,
  with half the period given to logic beyond each unit port, the first
  attempt gave host −389 ps, sequencer −318 ps, address generators −414 ps
  and AXI master −322 ps, all on paths that start at an input port (port to
  port through the unit, or into the descriptor-check multipliers and the
  read ID contexts). Register-to-register paths met in every unit. The row
  accumulate unit (+589 ps) and the 4 × 4 array (+694 ps) pass. The
  scratchpad, epilogue and row accumulate units were not placed. `make synth`
  maps the full-size design hierarchically in 49 minutes at 1.2 GB (about
  2.62 million cells, 97 macros), but OpenSTA does not yet read the joined
  netlist, so the full-size design is not timed (syn/README.rst).
  `make pnr` (routing) and the gate-level test from X in Icarus are not built.
- Paths that exceed the stage budget by reading: 48-bit address adds in one
  stage in the address generators, two 32-bit adds in one stage in the
  epilogue's saturating C add, a leading-zero count and 48-bit shift in one
  stage of the epilogue multiplier, 16:1 muxes ahead of the cursor step in
  the AXI read data path, and a one-cycle 32 × 256-bit drain mux in the row
  accumulate units.
- Coverage (90% of lines and branches) and the SymbiYosys proofs are not
  built. No property is yet written in the one-expression form that sby
  takes.
- Ten mutants survive (rows 2, 3, 5, 12, 13, 14, 26, 27, 29 and 30 of the
  mutants page), mostly because the test named for them cannot reach the
  line. Row 16 is waived as equivalent without an eqy proof. CI runs only
  the array and row accumulate rows.
- The sequencer pipeline model checks safety at two jobs. Progress is checked
  only in the message model, and at two jobs the fenced second job keeps the
  C gate from being exercised in the pipeline model.
- The MXFP4 1 × 16 block (M = 32, N = 512, B transposed) of the first design
  review finding has no top-level test. The 1 × 15 block with Kp = 256 has.
- A job with column scale or bias waits at every block boundary until the
  previous block has left the epilogue, because there is one vector buffer.
- Jobs with short K stall on tile slots: the C gate holds a job's drains
  until the previous job's record is back, so many small jobs in a row reach
  about two thirds of peak in the sequencer's own testbench.
- The descriptor prefetch holds four descriptors besides the four jobs
  inside, so up to eight entries past RING_HEAD can be read.
