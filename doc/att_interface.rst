Attention engine interface
==========================

The attention engine computes decode-time attention over a paged key-value
cache. A job is one KV head of one sequence. It reads R query rows, walks the
sequence's block table, streams the cached keys and values of a slice of the
sequence through an online softmax, and writes one output row per query row.
Jobs are queued by software as 128-byte descriptors in a ring in memory. The
engine has its own AXI4-Lite register port, AXI4 master port and interrupt,
and is usable without the matrix engine. Its top module is ``bmx_att_top``.

This page specifies everything that can be seen at those ports. It is the
reference for the testbench and the reference model.

Ports
-----

The ports are those of the matrix engine (``bmx_top``), with the same names,
widths and handshakes: ``clk``, ``rst_n``, the AXI4-Lite slave ``s_axil_*``
(12-bit address, 32-bit data), the AXI4 master ``m_axi_*`` (48-bit address,
256-bit data, 4-bit ID) and the level interrupt ``irq``.

AXI4 master behaviour
---------------------

Every burst is INCR with a size of 32 bytes, 1 to 16 beats long, and never
crosses a 4 KB boundary. Reads use IDs 0 to 15, with up to 8 bursts in flight
per ID (128 in all), and accept read data of different IDs interleaved beat
by beat. Every read is issued only when its destination has room for all of
its beats, so ``rready`` stays high. Writes use AWID 0, so their responses
return in order. A write burst's address is issued only once all its beats are
inside the engine, up to 8 write bursts are in flight, and completion records
have their own one-beat path that is served ahead of held data bursts.
``arcache`` and ``awcache`` are 0b0011 and ``arprot`` and ``awprot`` are 0.

Reset
-----

Reset follows the matrix engine's rule. While ``rst_n`` is low every
``valid`` and ``ready`` output of both ports and ``irq`` are low. Reset
returns every register to its reset value, drops every descriptor and job,
frees every buffer and ring slot and forgets every outstanding AXI
transaction. Memory contents are not reset. The first cycle with ``rst_n``
high is a normal cycle, in which a transfer offered on any port is handled
normally. The system that resets the engine in mid-traffic must reset the AXI
interconnect and memory side with it.

Registers
---------

The register map, access rules and reset values are those of the matrix
engine (Interface specification, Registers) with two differences. ID reads
0x42410001 (block ``BA``, version 0.1 in bits 15:0), and the descriptor ring
holds 128-byte entries, so RING_BASE_LO holds bits 31:7 of the ring base and
bits 6:0 read as zero.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ID
     - RO
     - 0x42410001
   * - 0x004
     - CTRL
     - RW
     - Bit 0 ``enable``, bit 1 ``resume`` (write 1, reads 0)
   * - 0x008
     - STATUS
     - RO
     - Bit 0 ``busy``, bit 1 ``halted``, bits 15:8 error code of the halt
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - Bit 0 ``done``, bit 1 ``error``
   * - 0x010
     - IRQ_ENABLE
     - RW
     - Bit 0 enables ``done``, bit 1 enables ``error``
   * - 0x014, 0x018
     - RING_BASE_LO, RING_BASE_HI
     - RW while idle
     - Descriptor ring base, bits 31:7 and bits 47:32
   * - 0x01C
     - RING_SIZE
     - RW while idle
     - Log2 of the number of entries, 1 to 16
   * - 0x020
     - RING_TAIL
     - RW
     - Index one past the last valid descriptor
   * - 0x024
     - RING_HEAD
     - RO
     - Index of the next descriptor to complete
   * - 0x028, 0x02C
     - COMP_BASE_LO, COMP_BASE_HI
     - RW while idle
     - Completion ring base, bits 31:5 and bits 47:32
   * - 0x030
     - ERROR_INFO
     - RO
     - Bits 15:0 ring index of the failed job, bits 17:16 its AXI response
       (0 for a malformed descriptor and for code 0x16)
   * - 0x034
     - JOB_COUNT
     - RO
     - Completion records written since reset

The ring, the completion records (32 bytes at COMP_BASE + 32·index, in ring
order, after the job's last write response), RING_HEAD, JOB_COUNT, the
interrupt, the halt and the resume behave exactly as in the matrix engine
(Interface specification, Descriptor ring, Completions and interrupts,
Errors). The descriptor at ring index i is at RING_BASE + 128·i. The cycle
bounds on the halt after a completion record write error hold for the matrix
engine only, and no such bound is stated for this engine.

Job
---

A job reads the keys and values of positions [S, S + L) of one KV head of a
sequence of Lseq positions, for R = G·T query rows. G is the number of query
heads that share the KV head and T the number of query tokens per head. Row r
belongs to query token τ = floor(r / G) and head g = r mod G (τ-major order).

Row r sees position t when S ≤ t < S + L and, for a causal job,
t ≤ Lseq − T + τ. For each row the engine computes, in the numerics below,

    O[r] = V scale · Σ_t 2^(s[r,t] − m[r]) · v[t] / l[r],
    s[r,t] = scale · (q[r] · k[t]),  m[r] = max_t s[r,t],
    l[r] = Σ_t 2^(s[r,t] − m[r]),

with the sums and the maximum over the positions that row r sees. The softmax
scale of the descriptor already includes log2 e and any K dequantization
scale. In partial mode the engine writes V scale · Σ_t 2^(s − m) · v[t]
without the division, and the pair (m[r], l[r]), so that slices of one
sequence can be merged.

Position t of the head is stored at

    K base + page[floor(t / P)] · page stride + (t mod P) · token stride

and likewise from V base, where page[i] is entry i of the block table, a
little-endian array of 32-bit page numbers. A K or V row holds the D elements
of one position, contiguous, D·e bytes, with e = 2 for BF16 and 1 for the FP8
formats.

With ``append`` set, the T new tokens' K and V rows are copied first into
positions Lseq − T to Lseq − 1 of the cache. New token τ is read from new K
base + τ · new stride and new V base + τ · new stride, already in the cache
format, and written to the K and V rows of position Lseq − T + τ. A job can
read its own appended positions.

Descriptor
----------

Word w of a descriptor is the little-endian 32-bit word at byte 4w. Every bit
that the table does not name is reserved and must be 0. A 48-bit address is
split into a low word (bits 31:0) and a high word (bits 47:32 in bits 15:0).

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 1:0
     - KV format: 0 BF16, 1 E4M3, 2 E5M2 (3 reserved)
   * - 0
     - 4
     - Output format: 0 FP32, 1 BF16
   * - 0
     - 5
     - Mode: 0 normalized, 1 partial
   * - 0
     - 6
     - Causal
   * - 0
     - 7
     - Append
   * - 0
     - 8
     - Fence
   * - 1
     - 4:0, 12:8
     - G (1 to 16), T (1 to 16), with R = G·T at most 16
   * - 1
     - 17:16
     - D code: 0 for 64, 1 for 128, 2 for 256 (3 reserved)
   * - 1
     - 22:20
     - P code: page size 16·2^code tokens, code 0 to 4 (5 to 7 reserved)
   * - 2, 3, 4
     - 19:0
     - Lseq (1 to 2^20 − 1), S, L
   * - 5
     - 31:0
     - Softmax scale, FP32
   * - 6
     - 31:0
     - V scale, FP32
   * - 7
     - 31:0
     - Reserved
   * - 8, 9
     -
     - Block table base
   * - 10, 11
     -
     - K base
   * - 12, 13
     -
     - V base
   * - 14, 15
     - 31:0
     - Page stride, token stride (bytes, shared by K and V)
   * - 16, 17
     -
     - Q base
   * - 18, 19
     - 31:0
     - Q head stride, Q token stride
   * - 20, 21
     -
     - O base
   * - 22, 23
     - 31:0
     - O head stride, O token stride
   * - 24, 25
     -
     - Statistics base (partial mode)
   * - 26, 27
     -
     - New K base (append)
   * - 28, 29
     -
     - New V base (append)
   * - 30
     - 31:0
     - New token stride (append)
   * - 31
     - 31:0
     - Reserved

Query row r is read from Q base + g · Q head stride + τ · Q token stride as D
BF16 values. Output row r is written to O base + g · O head stride + τ · O
token stride as D FP32 or BF16 values. In partial mode the pair of row r is
written as two FP32 values, m then l, at statistics base + 8r. Fields that the
job does not use (statistics base in normalized mode, the new bases and stride
without append) are not checked and not used. The reserved bits of those words
are not checked either.

Validation
----------

The engine checks every descriptor before it starts it. A malformed
descriptor touches no memory beyond its own read. It gets an error record in
ring order and halts the ring as in the matrix engine. The first matching
row of this table gives the code.

.. list-table::
   :header-rows: 1

   * - Code
     - Condition
   * - 0x02
     - A reserved bit is set, or a reserved encoding is used (KV format 3, D
       code 3, P code above 4), or partial mode with BF16 output
   * - 0x01
     - G or T is 0 or above 16, R above 16, Lseq or L is 0, T above Lseq,
       S not a multiple of 16, or S + L above Lseq
   * - 0x03
     - A base or stride of K, V, Q, O, statistics or the new rows is not a
       multiple of 32 bytes, the block table base is not a multiple of 4, the
       token stride is below D·e, or, with append, the new token stride is
       below D·e
   * - 0x04
     - The last byte of Q, O, statistics, new K or new V rows, or of the
       block table entries that the job reads, lies at or past 2^48
   * - 0x05
     - Normalized mode and some row sees no position (causal and
       S > Lseq − T)

The extent of the Q rows is Q base + (G − 1)·Q head stride + (T − 1)·Q
token stride + 2D, and that of O likewise with the O strides and the O row
length. Statistics take 8R bytes and the new rows (T − 1)·new stride + D·e
bytes. The block table entries read are those of pages floor(B / P) to
floor((E − 1) / P). Without append B is S and E is S + L. With append B is
min(S, Lseq − T) and E is Lseq, because the appended positions can lie on
pages before the slice. No
position arithmetic wraps.

A page whose rows pass 2^48 is found only when its table entry has been read.
Page address A = base + page · page stride is checked for K and V, and the
page fails when A + (P − 1) · token stride + D·e is above 2^48. The job then
fails with code 0x16 as on an AXI error response.

Numerics
--------

All FP32 results are rounded to nearest even (RNE) with gradual underflow and
overflow to infinity. "RNE32(x)" below is the FP32 value nearest the exact
real x. Integer arithmetic is exact.

Element decoding
~~~~~~~~~~~~~~~~

An element with sign s, biased exponent field E and fraction F of m bits
(BF16: m = 7, bias 127; E4M3: m = 3, bias 7; E5M2: m = 2, bias 15) has the
significand sig = F + 2^m when E ≠ 0 and sig = F when E = 0, the effective
exponent e = max(E, 1), and the value (−1)^s · sig · 2^(e − bias − m). BF16
and E5M2 encode infinity and NaN as IEEE 754 does. E4M3 has no infinity, and
only E = 15 with F = 7 is NaN.

Block floating point
~~~~~~~~~~~~~~~~~~~~

A vector of elements is converted to 16-bit signed integers that share one
exponent. Let X be the largest e over its finite nonzero elements (X = 1 when
there is none). Each finite element becomes

    a = floor(sig · 2^(14 − m) / 2^(X − e)),   i = −a if s else a,

so 0 ≤ a < 2^15 and the element is approximately i · 2^(X − bias − 14). The
vector's exponent is x = X − bias. Infinite and NaN elements become 0 here and
are handled under Special values.

.. list-table::
   :header-rows: 1

   * - Vector
     - Elements
     - Exponent
   * - Q row r
     - its D BF16 elements
     - xq[r]
   * - K position t
     - its D elements
     - xk[t]
   * - V dimension d in block b
     - element d of each position of block b inside [S, S + L)
     - xv[b,d]

The conversion of V uses only positions inside the slice, so memory outside
the slice never affects a result.

Scores
~~~~~~

For each row r and visible position t,

    dot = Σ_d q[r,d] · k[t,d]                 (exact, |dot| < 2^39)
    s1  = RNE32(dot · 2^(xq[r] + xk[t] − 28))
    s   = RNE32(s1 · scale)

Exp2
~~~~

The engine forms 2^(x − y) for FP32 values y ≥ x with the function
EXP2(y, x), which returns an integer in [0, 2^16] with 16 fraction bits.

1. d = RNE32(y − x). If d ≥ 20, the result is 0.
2. δ = floor(d · 2^16), n = floor(δ / 2^16), f = δ mod 2^16, i = floor(f /
   2^10), r = f mod 2^10.
3. y' = E[i] − floor((E[i] − E[i + 1]) · r / 2^10), with the table
   E[i] = round(2^(20 − i/64)) for i = 0 to 64 (rounded to the nearest
   integer; no entry is a tie).
4. The result is floor((y' + 2^(n + 3)) / 2^(n + 4)).

EXP2(y, y) is 2^16, which is 1.0, for a finite y, and EXP2(−inf, −inf) is 0,
so a row that has seen only −inf scores takes no correction.

Softmax
~~~~~~~

Positions are taken in blocks of 16, block b holding positions S + 16b to
S + 16b + 15 (those at or past S + L are absent). Each row keeps a running
maximum m, a sum l and a seen flag, which is clear at the start of the job.
For block b, let V be the set of positions of the block that row r sees. If V
is empty, the row's state and accumulator do not change. Otherwise:

    bmax  = max of s[r,t] over t in V
    m'    = bmax if not seen, else max(m, bmax)
    p[t]  = EXP2(m', s[r,t]) for t in V, else 0
    c     = EXP2(m', m)            (used only when seen)
    psum  = Σ_t p[t]               (exact, below 2^21)
    l'    = psum / 2^16 if not seen, else RNE32(RNE32(l · c/2^16) + psum/2^16)

and then m = m', l = l' and seen is set. The maximum orders −0 below +0.

Values
~~~~~~

For each row r that sees a position of block b and each dimension d,

    pv     = Σ_t p[t] · v[t,d]                     (exact, |pv| < 2^36)
    bsum   = RNE32(pv · 2^(xv[b,d] − 30))
    acc'   = bsum if this is the row's first visible block,
             else RNE32(RNE32(acc · c/2^16) + bsum)

where v[t,d] is the block floating point integer of V and is 0 for positions
outside the slice. The sum of two zeros of opposite sign is +0.

Output
~~~~~~

After the last block, in normalized mode (every row is seen, and l ≥ 1):

    ρ    = RCP(l)
    f    = RNE32(V scale · ρ)
    O    = RNE32(acc · f)

In partial mode O = RNE32(acc · V scale), and the statistics are (m, l). A row
that sees no position writes +0 for every O element and, in partial mode,
(m, l) = (−inf, +0). With BF16 output each FP32 result is rounded once more
to BF16 with RNE, overflowing to infinity, and a NaN becomes 0x7FC0.

RCP(l) takes l = 2^k · x / 2^23 with the integer x in [2^23, 2^24). With
j = floor((x − 2^23) / 2^16) and the table R[j] = round(2^24 / (257 + 2j)) for
j = 0 to 127 (nearest integer), it sets y = R[j] · 2^16 and applies two
Newton steps

    t = floor(x · y / 2^23),  u = 2^33 − t,  y = floor(y · u / 2^32)

and returns RNE32(y · 2^(−32 − k)).

Special values
~~~~~~~~~~~~~~

NaN and infinity follow what a float64 evaluation of the formulas of Job
would give, with the one exception that 2^z of a finite z is taken as
positive. The engine produces one NaN, 0x7FC00000 (0x7FC0 in BF16).

1. A score is NaN when a NaN is among q[r] or k[t], when an infinite element
   meets a zero in the same dimension, or when the products hold +inf and
   −inf. Otherwise, when the products hold infinities of one sign, s1 is
   that infinity. The multiplication by the softmax scale then follows IEEE
   754, and s1 and s also overflow to infinity in rounding. A zero here is an
   element whose value is ±0. A finite nonzero element whose block floating
   point integer is 0 is not a zero, and the sign of its product with an
   infinity comes from the sign bits of the two elements.
2. A row is NaN when one of its visible scores is NaN or +inf, or when every
   score it sees is −inf. Every O element of a NaN row is NaN, and its
   statistics are (NaN, NaN).
3. A visible position whose score is −inf has p = 0 and does not take part in
   the maximum.
4. For a row that is not NaN and dimension d, the block sum bsum of block b is
   NaN when a visible position of the block has a NaN v[t,d], an infinite
   v[t,d] with a score of −inf, or when the visible positions hold +inf and
   −inf in dimension d. It is ±inf when they hold infinities of that one
   sign. Infinite and NaN elements do not take part in xv[b,d].
5. An infinite accumulator stays infinite when it is multiplied by c, and
   infinities and NaN then propagate through the additions and the output
   multiplications as IEEE 754 specifies.

Error bound for the float64 check
---------------------------------

The float64 check decodes every element, evaluates the formulas of Job in
float64 with the same set of visible positions, and compares each output
element with

    bound = |V scale| · Vmax · (2σ + 2^-12 · n / l64 + 2^-14 · (1 + k))
            + |V scale| · 2^(xvmax − 13) + 2^-21 · |O64|
            + 2^-149 · (2b · |V scale| + l64 · Vmax + 1)

where, for row r and dimension d, Vmax is the largest |v[t,d]| that the row
sees, n the number of positions it sees, b the number of blocks in which it
sees a position, l64 its float64 sum, k the number of blocks in which its
float64 running maximum rose after its first visible block, xvmax the largest
xv[b,d] over the job's blocks, and σ, in the log2 domain, bounds the score
error:

    σ = |scale| · max_t Σ_d (|q[r,d]| · 2^(xk[t] − 14) + |k[t,d]| · 2^(xq[r] − 14))
        + 2^-22 · max_t |s64[r,t]| + 2^-20.

With BF16 output the bound gains 2^-8 · |O64| + 2^-134. Partial-mode results
are compared after dividing by the engine's own l, and m within
σ + 2^-22 · |m|. NaN and infinity must match exactly in class and sign, with
the two exceptions for overflow below.

Overflow is judged from the largest magnitude that a block sum or the
accumulator of row r and dimension d can reach,

    A = min(2^(2σ) · (1 + 3b · 2^-24) · W + 2^-14 · n · Vmax,
            (1 + 3b · 2^-24) · Σ_t |v[t,d]|).

W is the largest, over the blocks that the row sees, of the sum of
2^(s64[r,t] − m64) · |v[t,d]| over the visible positions with a finite score
up to and including that block, where m64 is the float64 running maximum
after the block. The sum over t in the second form runs over all of those
positions. When A reaches the FP32 overflow threshold 2^128 · (1 − 2^-25),
the element may be an infinity of either sign or NaN. Otherwise an element
whose O64 is finite may be an infinity of the sign of O64 when the result
itself can overflow. In normalized mode that is when |O64| + bound reaches
the threshold of the output format (2^128 · (1 − 2^-9) for BF16), and in
partial mode when |V scale| · A reaches the FP32 threshold.

The terms follow from the steps of Numerics. Truncating Q and K to 15
magnitude bits moves each product by less than the σ term, the two score
roundings add 2^-23 each, and the weights 2^(s − m)/l are a convex combination
whose relative change is at most about ln 2 · 2σ < 2σ. EXP2 is within
3 · 2^-16 of its exact value (table interpolation, the floor of δ and the last
rounding), which moves the weights by at most 2^-12 · n / l in all and each
correction by 2^-14. Truncating V moves every element by less than
2^(xv − 14). The remaining roundings are below 2^-21 relative.

Results in the subnormal range lose that relative accuracy. A rounding there
errs by up to 2^-150 absolute. The value path rounds three times per visible
block (the block sum, the corrected accumulator and the sum). Each error is
then multiplied by corrections of at most 1 and by about |V scale| or less at
the output, which gives 3b · 2^-150 · |V scale|, within the term
2^-149 · 2b · |V scale|. In normalized mode f is
subnormal when V scale · ρ is below 2^-126, and its error of 2^-150 is
multiplied by |acc| ≤ l · Vmax, which 2^-149 · l64 · Vmax covers while the
engine's l is below 2 · l64. The rounding of O adds 2^-150, and that of a
BF16 subnormal 2^-134.

The unnormalized weights of A are off by at most a factor of 2^(2σ), each p
by at most 3 · 2^-16, and each of the 3b roundings of a block sum or of the
accumulator by 2^-24 relative, while truncating V only reduces magnitudes.
The second form holds because no p and no correction exceeds 1, and it keeps
A finite when σ is large. No block sum or accumulator can overflow while A is
below the threshold. Once one has, the infinite accumulator stays infinite
under the correction and can meet a later block sum of the other sign, so the
result may be an infinity of either sign or NaN.

Ordering and memory access
--------------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Writes of a job (append, O, statistics) and reads or writes of any
       later job
     - Ordered. A job's writes, and its append source reads, start only after
       the previous job's completion record has its OKAY response. A record
       that is issued but has no response yet does not open the gate.
   * - A job's append writes and its own reads of the appended positions
     - Ordered. A block that holds an appended position is read only after
       every append write of the job has its response.
   * - Append writes of a job and K or V reads of a later job
     - Ordered. A job's K and V reads start only after every append write
       that earlier jobs ask for has its response, including appends not yet
       issued.
   * - Append of job j + 1 over positions that job j reads (a rolled-back
       sequence)
     - Ordered. Job j + 1 writes only after job j's good record, so job j
       reads the old rows. If job j fails, job j + 1 writes nothing.
   * - O or statistics writes of a job and reads of a later job
     - Free, unless the later job has the fence bit, which holds all of its
       reads, append source reads included, until every earlier job's
       completion record has its OKAY response.
   * - Two jobs that read the same pages (prefix sharing)
     - Free. Reads never change memory.
   * - O rows of one job that overlap
     - Rows are written in increasing r, so the later row holds the shared
       bytes.
   * - O or statistics of a job over its own Q, K, V or block table
     - Free. The result is undefined.
   * - Append source rows over the positions they are copied to
     - Free. The result is undefined.
   * - A completion record and data writes of a later job
     - The record is issued first. The next job's writes wait for its
       response.

A read held by one of these rules never holds back a read of an earlier job.
It is held before it is issued, so reads of different jobs can reach the port
in any order and the engine never deadlocks on its own reads. The engine
writes exactly the O rows, the statistics and the appended rows of each job,
each byte once, with strobes covering only those bytes, and no other byte
outside the completion ring.

Errors
------

.. list-table::
   :header-rows: 1

   * - Code
     - Cause
   * - 0x01 to 0x05
     - Malformed descriptor (Validation)
   * - 0x10
     - Descriptor read error
   * - 0x11
     - Block table read error
   * - 0x12
     - Q read error
   * - 0x13
     - K read error
   * - 0x14
     - V read error
   * - 0x15
     - Append source read error
   * - 0x16
     - Page address past 2^48
   * - 0x18
     - O write error
   * - 0x19
     - Statistics write error
   * - 0x1A
     - Append write error
   * - 0xFF
     - Completion record write error (fatal, no record is written)

An AXI error response (SLVERR or DECERR), or a page address past 2^48, fails
the job that issued the request. That job and every later job already handed
over are poisoned: they issue no new request, issued bursts finish and their
data is dropped. Earlier jobs complete first. The halt is set, and the error
record is written for the failed job alone, only when every issued read has
its last beat and every issued write its response. Appended positions of the
failed job may be partly written, O of the failed job may be partly written,
and later jobs have written nothing. Resume restarts at the next descriptor
with an empty pipeline.

Counting the cycle of the R handshake of a beat with SLVERR or DECERR as cycle
0, the poisoned jobs raise ``arvalid`` or ``awvalid`` for a new burst in cycle
5 at the latest, whatever the timing of the burst's other beats. For a write
error, a completion record included, the bound is cycle 4, counted from the B
handshake, and for a page address past 2^48 it is cycle 3, counted from the
cycle in which the walker finds it (that page is never requested). A burst
presented by then stays valid until its handshake, as AXI requires, and a burst
that has not been presented is not issued. For a descriptor read error the host
starts no descriptor read after cycle 4, but a descriptor read already started
is still issued and completed.

Targets
-------

Each target is measured from the RING_TAIL write to the last interrupt with
200-cycle reads and 50-cycle write responses.

.. list-table::
   :header-rows: 1

   * - Job
     - Target
   * - Decode, L = 4,096, R = 8, D = 128, E4M3, P = 16, pages at random
     - read port busy at least 85% of the cycles
   * - The same with a BF16 cache and R = 16 (G = 8, T = 2, causal)
     - at least 85%
   * - 32 jobs of L = 512 for different sequences (R = 8, D = 128, E4M3),
       10% random ready deassertion on every channel
     - at least 80%
   * - L = 64, R = 8, D = 128, E4M3, BF16 output
     - at most 1,800 cycles to the interrupt
