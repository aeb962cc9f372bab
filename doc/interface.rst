Interface specification
=======================

Balsamroot-MXU is a matrix engine that computes C = A×B (+C) for jobs that
software places as 64-byte descriptors in a ring in memory. The engine reads
its operands and writes its results through one AXI4 master port and is
controlled through an AXI4-Lite register port. This page specifies everything
that can be seen at those ports. It is the reference for the testbench and the
reference model.

Ports
-----

All ports are synchronous to ``clk``. There is one clock domain.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock for the engine and both AXI ports (450 MHz target)
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``
     - 
     - 12-bit address, 32-bit data
     - AXI4-Lite write channels (``awaddr``, ``awvalid``, ``awready``,
       ``wdata``, ``wstrb``, ``wvalid``, ``wready``, ``bresp``, ``bvalid``,
       ``bready``)
   * - ``s_axil_ar*``, ``s_axil_r*``
     - 
     - 12-bit address, 32-bit data
     - AXI4-Lite read channels (``araddr``, ``arvalid``, ``arready``,
       ``rdata``, ``rresp``, ``rvalid``, ``rready``)
   * - ``m_axi_ar*``, ``m_axi_r*``
     - 
     - 48-bit address, 256-bit data, 4-bit ID
     - AXI4 read channels (``arid``, ``araddr``, ``arlen``, ``arsize``,
       ``arburst``, ``arcache``, ``arprot``, ``arvalid``, ``arready``,
       ``rid``, ``rdata``, ``rresp``, ``rlast``, ``rvalid``, ``rready``)
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - 
     - 48-bit address, 256-bit data, 4-bit ID
     - AXI4 write channels (``awid``, ``awaddr``, ``awlen``, ``awsize``,
       ``awburst``, ``awcache``, ``awprot``, ``awvalid``, ``awready``,
       ``wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready``, ``bid``,
       ``bresp``, ``bvalid``, ``bready``)

AXI4 master behaviour
~~~~~~~~~~~~~~~~~~~~~

Every burst is INCR with a size of 32 bytes (``arsize`` and ``awsize`` are 5),
1 to 16 beats long, starts at a 32-byte aligned address and never crosses a
4 KiB boundary. ``arcache`` and ``awcache`` are ``4'b0011`` and ``arprot`` and
``awprot`` are ``3'b000``.

Reads use ``arid`` 0 to 15. The engine accepts read data of different IDs in
any order and interleaved beat by beat, and expects the bursts of one ID to
return in the order they were issued. At most 64 read bursts are outstanding,
and at most four on one ID. ``rready`` is high whenever the engine is out of
reset, except for one cycle after each beat that completes two words of one
request (the last word of a request that starts at a nonzero byte offset and
ends inside that beat). That cycle is the second after the beat's handshake,
or the third when the beat waits behind the second word of an earlier such
beat. ``rready`` is never low in two consecutive cycles.

Writes use ``awid`` 0, so write responses return in issue order. At most eight
write bursts are outstanding, completion records included. An address is issued only once every data beat of
its burst is buffered inside the engine, so ``wvalid`` stays high from the first
to the last beat of a burst unless ``wready`` is low. Write data may be sent
before its address. Byte strobes are set exactly for the bytes of C that the
job owns and for the completion record.

A response of SLVERR or DECERR on any read beat or write response is an error
(see Errors). EXOKAY is treated as OKAY.

Reset
-----

``rst_n`` is sampled on the rising edge of ``clk``. While it is low, every
``valid`` and ``ready`` output of both ports is low, so no transfer is offered
or accepted, and ``irq`` is low. Reset returns every register to its reset
value, drops every descriptor and job, frees every scratchpad half and
accumulator tile, and forgets every outstanding AXI transaction. Memory contents
are not reset. The first clock edge with ``rst_n`` high is a normal cycle, and a
transfer offered on any port in that cycle is handled normally.

A reset in the middle of traffic abandons outstanding AXI transactions. The
system that resets the engine must reset the interconnect and memory side of
the AXI ports with it, because beats or responses of transactions issued before
the reset would otherwise be taken for new ones.

Registers
---------

Registers are 32 bits wide at 32-bit aligned offsets. Accesses are single
beats. ``wstrb`` is honoured per byte on RW registers. A write is accepted in
the cycle that completes both its address and its data handshake, and takes
effect at the end of that cycle, before its response and even while ``bready``
is low. A read of an unmapped offset returns zero with OKAY. A write to an RO
register or to an unmapped offset is ignored with OKAY. A write to a register
that is writable only while idle is ignored with SLVERR when ``STATUS.busy``
is set.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x424D0100
     - Block identifier and version
   * - 0x004
     - CTRL
     - RW
     - 0
     - Bit 0 ``enable``: the host starts descriptor reads while set (see
       Descriptor ring). Bit 1 ``resume``: write 1 to leave the halted
       state. It reads as 0.
   * - 0x008
     - STATUS
     - RO
     - 0
     - Bit 0 ``busy``, bit 1 ``halted``, bits 15:8 error code of the halt
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - 0
     - Bit 0 ``done``, bit 1 ``error``
   * - 0x010
     - IRQ_ENABLE
     - RW
     - 0
     - Bit 0 enables ``done``, bit 1 enables ``error``
   * - 0x014
     - RING_BASE_LO
     - RW while idle
     - 0
     - Descriptor ring base, bits 31:6 (bits 5:0 read as zero)
   * - 0x018
     - RING_BASE_HI
     - RW while idle
     - 0
     - Descriptor ring base, bits 47:32 in bits 15:0
   * - 0x01C
     - RING_SIZE
     - RW while idle
     - 0
     - Bits 4:0, log2 of the number of ring entries, 1 to 16. A value of 0
       is used as 1, and values above 16 as 16. The register reads back the
       value written.
   * - 0x020
     - RING_TAIL
     - RW
     - 0
     - Index one past the last valid descriptor, bits 15:0, masked to the
       ring size
   * - 0x024
     - RING_HEAD
     - RO
     - 0
     - Index of the next descriptor to complete
   * - 0x028
     - COMP_BASE_LO
     - RW while idle
     - 0
     - Completion ring base, bits 31:5 (bits 4:0 read as zero)
   * - 0x02C
     - COMP_BASE_HI
     - RW while idle
     - 0
     - Completion ring base, bits 47:32 in bits 15:0
   * - 0x030
     - ERROR_INFO
     - RO
     - 0
     - Bits 15:0 ring index of the job that halted the ring, bits 17:16 the
       AXI response that caused it (0 for a malformed descriptor)
   * - 0x034
     - JOB_COUNT
     - RO
     - 0
     - Number of completion records written since reset

``STATUS.busy`` is set from the moment a descriptor is requested until its
completion record has its write response, and while any job or AXI transaction
is inside the engine. It can stay low for a few cycles after a RING_TAIL
write, before the first request. A write to RING_BASE_LO, RING_BASE_HI or RING_SIZE that
takes effect also sets RING_HEAD, RING_TAIL and the internal fetch pointer to 0,
so a ring set up again without a reset starts at entry 0.

Descriptor ring
---------------

The ring holds 2^n descriptors of 64 bytes at RING_BASE + 64·index. The
engine owns the entries from RING_HEAD up to RING_TAIL (exclusive, modulo the
ring size), so at most 2^n − 1 jobs are queued. Software writes descriptors
and then writes RING_TAIL. The engine holds up to four fetched descriptors that
have not yet started, checks each one, and starts the valid ones in ring order.
Together with the jobs already running, and because RING_HEAD moves only when
a record has its response, entries up to RING_HEAD + 8 can be read. A
descriptor is read after the RING_TAIL write that covers it has been accepted,
and it is read exactly once per pass around the ring unless a halt discards it
(see Errors). Clearing ``CTRL.enable`` stops the host starting descriptor
reads at the end of the cycle in which the write is accepted. A descriptor
read already started is still issued, possibly after that write and behind
other reads, and its job runs to completion like every job already fetched.
There are at most four such reads, because each started read holds one of the
four places for fetched descriptors.

Descriptor
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 2:0
     - Input format: 0 INT8, 1 FP8 E4M3, 2 FP8 E5M2, 3 MXFP4 (E2M1 with E8M0
       block scales). 4 to 7 are reserved.
   * - 0
     - 6:4
     - Output format: 0 FP32, 1 INT32, 2 BF16, 3 FP8 E4M3, 4 INT8. 5 to 7 are
       reserved.
   * - 0
     - 8, 9
     - A transposed, B transposed
   * - 0
     - 10, 11, 12, 13
     - ReLU, C input, column scale enable, bias enable
   * - 0
     - 14
     - Fence
   * - 0
     - 3, 7, 31:15
     - Reserved, must be zero
   * - 1
     - 15:0, 31:16
     - M, N (1 to 65,535)
   * - 2
     - 15:0, 31:16
     - K (1 to 65,535), A base bits 47:32
   * - 3, 4
     - 31:0
     - A base bits 31:0, A stride in bytes
   * - 5
     - 31:0
     - B base bits 31:0
   * - 6
     - 15:0, 31:16
     - B base bits 47:32, C base bits 47:32
   * - 7, 8, 9
     - 31:0
     - C base bits 31:0, B stride, C stride
   * - 10
     - 31:0
     - A scale base bits 31:0
   * - 11
     - 15:0, 31:16
     - A scale base bits 47:32, B scale base bits 47:32
   * - 12
     - 31:0
     - B scale base bits 31:0
   * - 13
     - 31:0
     - Column scale base bits 31:0
   * - 14
     - 15:0, 31:16
     - Column scale base bits 47:32, bias base bits 47:32
   * - 15
     - 31:0
     - Bias base bits 31:0

Words are little-endian 32-bit values, word 0 at the lowest address.

Operand layout
~~~~~~~~~~~~~~

Every operand is stored as rows at its base address plus a multiple of its
stride. Bases and strides have no alignment requirement. An element of an 8-bit
format takes one byte. MXFP4 elements take four bits, two per byte, the even
element in the low nibble. A row of an odd number of MXFP4 elements ends in a
byte whose high nibble is ignored.

.. list-table::
   :header-rows: 1

   * - Operand
     - Natural layout
     - Transposed layout
   * - A (M×K)
     - element (m, k) in row m, position k
     - element (m, k) in row k, position m
   * - B (K×N)
     - element (k, n) in row k, position n
     - element (k, n) in row n, position k
   * - C (M×N)
     - element (m, n) in row m, position n
     - not available

For MXFP4 the E8M0 scale of A row m in K group g (elements 32g to 32g+31) is
the byte at A scale base + g·M + m, and the scale of B column n in group g is
the byte at B scale base + g·N + n. Scale bases are read only for MXFP4. The
column scale and the bias of column n are little-endian FP32 values at column
scale base + 4n and bias base + 4n, read only when enabled. C input elements
are read from C itself in the output format.

Validation
~~~~~~~~~~

A descriptor is malformed if any of the following holds. It then touches no
memory and completes with the first matching code of this list.

.. list-table::
   :header-rows: 1

   * - Code
     - Condition
   * - 0x01
     - M, N or K is zero
   * - 0x02
     - A reserved format encoding or a reserved control bit is set
   * - 0x03
     - The C stride is smaller than N times the output element size
   * - 0x04
     - An operand that the job reads or writes ends past 2^48, that is base +
       (rows − 1)·stride + row bytes > 2^48 for A, B or C, or base + bytes >
       2^48 for a scale array (ceil(K/32)·M or ceil(K/32)·N bytes) or a column
       vector (4N bytes)

Arithmetic
----------

Products are exact. Each output element is accumulated over groups of 32
consecutive K steps (0 to 31, 32 to 63, and so on). A short last group is
padded with zero products.

Element decoding follows the OCP 8-bit floating point and microscaling formats.

.. list-table::
   :header-rows: 1

   * - Format
     - Bias
     - Special values
     - Smallest magnitude
   * - INT8
     - 
     - none, two's complement
     - 1
   * - E4M3
     - 7
     - S.1111.111 is NaN, no infinity, largest 448
     - 2^-9
   * - E5M2
     - 15
     - S.11111.00 is infinity, S.11111.xx with xx ≠ 0 is NaN
     - 2^-16
   * - E2M1
     - 1
     - none, largest 6
     - 0.5
   * - E8M0 scale
     - 127
     - 0xFF is NaN, value 2^(s − 127) otherwise
     - 2^-127

Group sum
~~~~~~~~~

The group sum is the exact sum of the group's 32 products in fixed point. Its
least significant bit is 1 for INT8, 2^-2 for MXFP4, 2^-18 for E4M3 and 2^-16
for E5M2. E5M2 products are first truncated toward minus infinity to a multiple
of 2^-16, so a negative product with bits below 2^-16 moves away from zero.
Every other product is exact.

A group is NaN if any operand in it is NaN, if an infinite operand is
multiplied by a zero, or if it contains both a +infinity and a −infinity
product. Otherwise it is +infinity or −infinity if it contains an infinite
product of that sign, and finite otherwise.

INT8 path
~~~~~~~~~

For INT8 the group sums are added in INT32 in increasing K order. The sum
cannot overflow for K up to 65,535.

Floating-point path
~~~~~~~~~~~~~~~~~~~

For E4M3, E5M2 and MXFP4 each finite group sum is multiplied by 2^(sa − 127) ·
2^(sb − 127), where sa is the scale of the A row and sb the scale of the B
column for that group (both 127 for the FP8 formats), and rounded once to FP32
with round to nearest even. Overflow gives infinity and small results become
subnormal or zero as IEEE 754 specifies. An exact zero group sum gives +0. A
NaN scale makes the group NaN. The rounded value of the first group of an
element is its accumulator. Every later group is added to the accumulator in
increasing K order as an IEEE 754 single-precision addition with round to
nearest even. NaN results are the canonical NaN 0x7FC00000. Infinities of both
signs in one addition give NaN.

Epilogue
~~~~~~~~

The accumulator value of element (m, n) goes through these steps in order.
Each step that is not enabled passes the value unchanged. Floating-point steps
round to nearest even and follow IEEE 754.

1. If the column scale or bias is enabled, or the output format is FP32, BF16
   or E4M3, an INT32 accumulator is converted to FP32 with round to nearest
   even. Otherwise the value stays an integer.
2. Column scale: the value is multiplied by the FP32 column scale of n.
3. Bias: the FP32 bias of n is added.
4. C input: the C element, read in the output format and converted to the
   value's type, is added. The conversion is exact except for an INT32 C
   element going to FP32, which rounds to nearest even. The integer addition
   saturates to the INT32 range.
5. ReLU: a negative value, −0 included, becomes +0. NaN stays NaN.
6. Conversion to the output format.

.. list-table::
   :header-rows: 1

   * - Output
     - Bytes
     - Conversion
   * - FP32
     - 4
     - unchanged, NaN canonical
   * - INT32
     - 4
     - from FP32 round to nearest even, saturating, NaN gives 0
   * - BF16
     - 2
     - round to nearest even, overflow gives infinity, NaN gives 0x7FC0
   * - E4M3
     - 1
     - round to nearest even, saturating to ±448 (infinities too), NaN gives
       0x7F
   * - INT8
     - 1
     - round to nearest even where the value is FP32, saturating to −128 and
       127, NaN gives 0

Error bound for the float64 check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let the exact result be S = Σ_g s_g, where s_g is the exact scaled sum of group
g, and let G be the number of groups. The engine rounds each s_g once and each
of the G − 1 additions once, each with relative error at most u = 2^-24 (plus
an absolute error of at most 2^-150 per rounding in the subnormal range).
The FP32 accumulator therefore lies within
``G · u · Σ_g |s_g| · (1 + u)^G + G · 2^-149`` of S. For E5M2 each product may
also lose less than 2^-16 to truncation, which adds up to 32 · 2^-16 · 2^(sa +
sb − 254) per group. The float64 check computes ``Σ |s_g|`` from the decoded
operands and applies this bound before the epilogue. Output conversion adds
half a unit in the last place of the output format.

Ordering and memory access
--------------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - C writes of a job and C reads or writes of the next job
     - Ordered. A job's C reads and writes start only after the previous
       job's completion record has come back without error.
   * - C writes of a job and operand, scale or vector reads of a later job
     - Free, unless the later job has the fence bit, which holds all of its
       reads until every earlier job has completed.
   * - C of a job overlapping its own A, B, scale or vector inputs
     - Free. The result is undefined.
   * - Two elements of one job's C on the same byte (a C stride that overlaps
       rows)
     - Excluded by validation only when the stride is shorter than a row.
       Any other overlap gives an undefined value in the shared bytes.
   * - A completion record and C data of a later job
     - The record is issued first. The next job's C writes wait for its
       response.
   * - A descriptor read and a completion record or C write to the same
       address
     - Free. Software must not place C or the completion ring over live
       descriptors.
   * - Register writes and reads on the same offset in one cycle
     - The read returns the value before the write.
   * - A RING_TAIL write while a descriptor fetch is under way
     - The fetch in flight is unaffected, and fetching continues to the new
       tail.

The engine writes every byte of C exactly once per job (every element of M×N,
with strobes cleared on every other byte of a beat) and writes no byte outside
C and the completion ring. Each C beat of a job is written before its
completion record is issued.

Completions and interrupts
--------------------------

Each descriptor gets a 32-byte completion record at COMP_BASE + 32·index,
written with all strobes set, in ring order, after every data write response of
its job.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 1:0
     - Ring index
   * - 2
     - Error code (0 for success)
   * - 3
     - Bit 7 is 1 (record valid), bits 6:0 zero
   * - 7:4
     - Value of JOB_COUNT after this record, so the first record after reset
       holds 1
   * - 31:8
     - Zero

When a good record has its OKAY write response, RING_HEAD advances past its
index, JOB_COUNT increments and ``IRQ_STATUS.done`` is set. The three change
together at the end of the cycle after the response handshake, so a read
accepted two cycles after the handshake returns the new values. A write that
clears ``done`` and is accepted in the cycle after the handshake leaves
``done`` set, because a set and a clear of an IRQ_STATUS bit in the same cycle
leave it set.

Errors
------

A malformed descriptor gets an error record in ring order, after every earlier
job has completed. An AXI error response (SLVERR or DECERR) on a descriptor,
operand, scale, vector or C input read, or on a C write response, fails the job
that issued it. Every later job that the engine had already fetched is
discarded without a record and without any further memory access of its own,
and fetched again after the resume. Issued bursts always finish, because AXI
requires every beat and every response.

Counting the cycle of the R handshake of a beat with SLVERR or DECERR as cycle
0, the failed job and every later job raise ``arvalid`` or ``awvalid`` for a
new burst in cycle 5 at the latest, whatever the timing of the burst's other
beats. For a C write error the bound is cycle 3, counted from the B handshake,
and for a completion record write error it is cycle 4, counted from the
record's B handshake. A burst presented by then stays valid until its
handshake, as AXI requires, and a burst that has not been presented is not
issued. For a descriptor read error the host starts no descriptor read after
cycle 4, but a descriptor read already started is still issued and completed.

.. list-table::
   :header-rows: 1

   * - Code
     - Cause
   * - 0x10
     - Descriptor read error
   * - 0x11
     - Operand (A or B) read error
   * - 0x12
     - MX scale read error
   * - 0x13
     - Column scale or bias read error
   * - 0x14
     - C input read error
   * - 0x15
     - C write error
   * - 0xFF
     - Completion record write error (fatal, no record is written)

The halt follows this order. Earlier jobs complete normally. Once every issued
read has returned its last beat, and every C write burst whose data the engine
has produced has been issued and has its response or has been discarded,
``STATUS.halted`` is set with the error code, ERROR_INFO is loaded, and then the
error record of the failed job is written. When its write response arrives,
RING_HEAD advances past the failed job, JOB_COUNT increments and
``IRQ_STATUS.error`` is set. C of the failed job may be partly written, and
later jobs have written nothing.

A write of 1 to ``CTRL.resume`` while ``STATUS.halted`` is set is remembered
and takes effect once the error record has its write response. ``halted`` and
the error code then clear, and fetching restarts at RING_HEAD with an empty
pipeline. A resume while the engine is not halted is ignored. Because
``halted`` is set before the error record is issued, software that sees the
error record always finds the engine halted.

A completion record write error discards every later job and halts the engine
with code 0xFF, ERROR_INFO holding the index of that record. The halt waits
until every outstanding transaction has finished and the discarded jobs have
drained, and a compute command that has started runs to the end of its K panel
first. A read of STATUS therefore returns ``halted`` no earlier than 11 and no
later than 367 cycles after the last handshake on the AXI4 master port.
RING_HEAD advances past the job whose record failed, JOB_COUNT does not
change, and the resume restarts at RING_HEAD. ``IRQ_STATUS.error`` is set when
the halt takes effect. If the error record of a halt itself fails, the code
becomes 0xFF, and a resume written before that failure is dropped, so software
must write it again.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Measurement
     - Target
   * - MAC utilization, INT8 and E4M3, M = N = 512, K = 1,024, BF16 output,
       200-cycle reads, from the RING_TAIL write to the last completion
     - at least 85%
   * - MAC utilization, MXFP4 with B transposed, same shape, 10% random ready
       deassertion
     - at least 80%
   * - 32×32×32 INT8 job, dense layouts, INT32 output, 200-cycle reads and
       50-cycle write responses, from the RING_TAIL write to ``irq``
     - at most 900 cycles

MAC utilization is M·N·K divided by 1,024 times the measured cycles.
