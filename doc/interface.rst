Bethel-RS Interface Specification
=================================

Bethel-RS encodes and decodes Reed-Solomon codes over GF(2^8). Your software
posts descriptors on four rings in memory and writes a producer index. The
block fetches each descriptor over its AXI4 manager port, reads the buffers
that the descriptor names, writes the result buffer and then writes one
status record for the descriptor. Decoding tries the hard-decision path first
at one symbol per cycle. A word that the hard path cannot correct, or whose
profile asks for it, goes to a soft engine, which runs generalized minimum
distance (GMD) decoding with every erasure attempt in one pass. A word that
still fails can be parked in one of 16 contexts and resumed when more check
symbols arrive.

This document is the reference for software and for verification. A
reference model written from it must agree with the block bit for bit.


Clocking and reset
------------------

The block has one clock (``i_clk``, 64 MHz) and one synchronous active-low
reset (``i_rst_n``). There is one clock domain, so a reset always resets the
whole block. The only asynchronous input is ``i_qreqn``, which passes through
a two-flop synchronizer. The register block runs on the free-running clock and
the rest of the block runs on a gated core clock that stops only while the
Q-Channel is in its stopped state.


Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 8 66

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_test_mode``
     - in
     - 1
     - Forces every clock gate open for scan. Must be low in operation. It has
       no other effect.
   * - ``i_psel``
     - in
     - 1
     - APB4 select
   * - ``i_penable``
     - in
     - 1
     - APB4 enable
   * - ``i_pwrite``
     - in
     - 1
     - APB4 write
   * - ``i_paddr``
     - in
     - 12
     - APB4 byte address
   * - ``i_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``o_pready``
     - out
     - 1
     - APB4 ready
   * - ``o_prdata``
     - out
     - 32
     - APB4 read data
   * - ``o_pslverr``
     - out
     - 1
     - APB4 error
   * - ``o_awvalid``, ``i_awready``
     - out, in
     - 1, 1
     - AXI4 write address handshake
   * - ``o_awid``
     - out
     - 4
     - Always 0
   * - ``o_awaddr``
     - out
     - 32
     - Write address
   * - ``o_awlen``
     - out
     - 8
     - Burst length minus one, 0 to 15
   * - ``o_awsize``
     - out
     - 3
     - Always 3 (8 bytes)
   * - ``o_awburst``
     - out
     - 2
     - Always 1 (INCR)
   * - ``o_awlock``
     - out
     - 1
     - Always 0
   * - ``o_awcache``
     - out
     - 4
     - Always 4'b0011
   * - ``o_awprot``
     - out
     - 3
     - Always 3'b000
   * - ``o_awqos``
     - out
     - 4
     - Always 0
   * - ``o_wvalid``, ``i_wready``
     - out, in
     - 1, 1
     - AXI4 write data handshake
   * - ``o_wdata``
     - out
     - 64
     - Write data, little-endian
   * - ``o_wstrb``
     - out
     - 8
     - Byte strobes, set only for bytes of the buffer
   * - ``o_wlast``
     - out
     - 1
     - Last beat of a burst
   * - ``i_bvalid``, ``o_bready``
     - in, out
     - 1, 1
     - AXI4 write response handshake
   * - ``i_bid``
     - in
     - 4
     - Ignored
   * - ``i_bresp``
     - in
     - 2
     - Write response
   * - ``o_arvalid``, ``i_arready``
     - out, in
     - 1, 1
     - AXI4 read address handshake
   * - ``o_arid``
     - out
     - 4
     - Always 0
   * - ``o_araddr``
     - out
     - 32
     - Read address
   * - ``o_arlen``
     - out
     - 8
     - Burst length minus one, 0 to 15
   * - ``o_arsize``, ``o_arburst``, ``o_arlock``, ``o_arcache``, ``o_arprot``,
       ``o_arqos``
     - out
     - 3, 2, 1, 4, 3, 4
     - Same constants as the write address channel
   * - ``i_rvalid``, ``o_rready``
     - in, out
     - 1, 1
     - AXI4 read data handshake
   * - ``i_rid``
     - in
     - 4
     - Ignored
   * - ``i_rdata``
     - in
     - 64
     - Read data, little-endian
   * - ``i_rresp``
     - in
     - 2
     - Read response
   * - ``i_rlast``
     - in
     - 1
     - Last beat of a burst
   * - ``o_irq``
     - out
     - 1
     - Interrupt, level, active high
   * - ``i_qreqn``
     - in
     - 1
     - Q-Channel quiescence request, active low, asynchronous
   * - ``o_qacceptn``
     - out
     - 1
     - Q-Channel accept, active low
   * - ``o_qdeny``
     - out
     - 1
     - Q-Channel deny
   * - ``o_qactive``
     - out
     - 1
     - Q-Channel activity

The ready outputs ``o_rready``, ``o_bready`` and ``o_pready`` are gated by
``i_rst_n`` in the same cycle, so that no transfer is accepted while reset is
low.


Registers
---------

The register block is an APB4 completer with a 12-bit byte address and 32-bit
data. ``i_pprot`` is ignored.

Access rules
~~~~~~~~~~~~

* An access completes with one wait state, except a write that the core
  must act on while the core clock is stopped (see Q-Channel). ``o_pready``
  is low in the first ``i_penable`` cycle and high in the second. Your
  testbench should still accept any number of wait states.
* A write takes effect at the clock edge that ends the cycle before
  ``o_pready`` rises, which is the first ``i_penable`` cycle unless the write
  waits for the core clock. That cycle is the write's cycle wherever this
  specification says that a write meets another event in the same cycle.
* Byte lanes whose ``i_pstrb`` bit is low keep their old value. A write-1-to-
  clear or write-only field acts only on strobed lanes.
* Reserved bits read 0 and ignore writes.
* A read of the write-only register ``CTX_RELEASE`` returns 0 without an
  error.
* A write that gets ``o_pslverr`` changes nothing. A read that gets
  ``o_pslverr`` returns 0.

``o_pslverr`` is asserted in the last cycle of the access in these cases:

* the address is not in the register map, or address bits [1:0] are not
  zero,
* a write to a read-only register, whatever ``i_pstrb`` says,
* a write to ``DESC_BASE``, ``STAT_BASE`` or ``CONS`` of a queue whose
  ``QSTATUS.STATE`` is not DISABLED,
* a write to ``QCTRL`` that would change ``SIZE_LOG2`` while the queue is not
  DISABLED,
* a write to ``QCTRL`` that would set ``SIZE_LOG2`` outside 2 to 12.

Register map
~~~~~~~~~~~~

Queue registers repeat for q = 0 to 3 at ``0x100 + 0x20*q``. Profile
registers repeat for p = 0 to 7 at ``0x200 + 0x10*p``. Offsets ``0x118`` and
``0x11C`` of each queue window are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 16 16 10 14 44

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x42544831
     - The characters "BTH1"
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - Version 1.0
   * - 0x008
     - ``IRQ_STATUS``
     - W1C
     - 0x00000000
     - Interrupt causes
   * - 0x00C
     - ``IRQ_ENABLE``
     - RW
     - 0x00000000
     - Interrupt enables, same bits as ``IRQ_STATUS``
   * - 0x010
     - ``CTX_TIMEOUT``
     - RW
     - 0x00000000
     - Cycles a parked context waits, 0 never expires
   * - 0x014
     - ``CTX_RELEASE``
     - WO
     - 0x00000000
     - Releases a parked context
   * - 0x018
     - ``CTX_STATE``
     - RO
     - 0x00000000
     - State of every context
   * - 0x01C
     - ``CTX_OWNER``
     - RO
     - 0x00000000
     - Owning queue of every context
   * - 0x020
     - ``ERR_ADDR``
     - RO
     - 0x00000000
     - Address of the last failed status write
   * - 0x024
     - ``ERR_INFO``
     - RO
     - 0x00000000
     - Queue and valid flag of that failure
   * - 0x028
     - ``QCH_STATUS``
     - RO
     - 0x00000002
     - Q-Channel state
   * - 0x02C
     - ``CONFIG``
     - RO
     - Build
     - Soft engines of the build
   * - 0x100+0x20*q
     - ``QCTRL``
     - RW
     - 0x00000200
     - Enable, abort, ring size
   * - 0x104+0x20*q
     - ``QSTATUS``
     - RO
     - 0x00000004
     - Queue state and drain count
   * - 0x108+0x20*q
     - ``DESC_BASE``
     - RW
     - 0x00000000
     - Descriptor ring base
   * - 0x10C+0x20*q
     - ``STAT_BASE``
     - RW
     - 0x00000000
     - Status ring base
   * - 0x110+0x20*q
     - ``PROD``
     - RW
     - 0x00000000
     - Producer index
   * - 0x114+0x20*q
     - ``CONS``
     - RW
     - 0x00000000
     - Consumer index
   * - 0x200+0x10*p
     - ``PCODE``
     - RW
     - 0x002000FF
     - Length, extension, check count, first root
   * - 0x204+0x10*p
     - ``PPUNCT``
     - RW
     - 0x00000000
     - Puncture mask
   * - 0x208+0x10*p
     - ``PPOLICY``
     - RW
     - 0x00000001
     - Soft-path policy, erase threshold, acceptance limit
   * - 0x20C+0x10*p
     - ``PSTATUS``
     - RO
     - 0x00000001
     - Profile check result

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 12 14 56

   * - Register
     - Bits
     - Field
     - Description
   * - ``IRQ_STATUS``
     - [3:0]
     - ``DONE[q]``
     - Set when a status record of queue q has been written and ``CONS`` has
       moved past it
   * -
     - [7:4]
     - ``QERR[q]``
     - Set when a status write of queue q got an error response
   * -
     - [11:8]
     - ``ABORT_DONE[q]``
     - Set when an abort of queue q has finished
   * -
     - [12]
     - ``CTX_EXPIRED``
     - Set when a parked context expires
   * - ``IRQ_ENABLE``
     - [12:0]
     - as above
     - ``o_irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is 1
   * - ``CTX_TIMEOUT``
     - [31:0]
     - ``TIMEOUT``
     - Expiry time of a parked context in core clock cycles. 0 disables
       expiry.
   * - ``CTX_RELEASE``
     - [3:0]
     - ``CONTEXT``
     - Writing frees the named context if it is parked. The write is ignored
       for a free or busy context, and when ``i_pstrb[0]`` is low.
   * - ``CTX_STATE``
     - [2c+1:2c]
     - ``STATE[c]``
     - Context c: 0 free, 1 busy, 2 parked
   * - ``CTX_OWNER``
     - [2c+1:2c]
     - ``OWNER[c]``
     - Queue that owns context c, 0 for a free context
   * - ``ERR_ADDR``
     - [31:0]
     - ``ADDR``
     - Address of the last status record whose write failed
   * - ``ERR_INFO``
     - [1:0]
     - ``QUEUE``
     - Queue of that record
   * -
     - [31]
     - ``VALID``
     - Set with ``ERR_ADDR``. Cleared when you write 1 to the ``QERR`` bit of
       the queue that ``QUEUE`` names, unless a new failure is recorded in the
       same cycle.
   * - ``QCH_STATUS``
     - [0]
     - ``STOPPED``
     - The core clock is stopped (Q-Channel in its stopped state)
   * -
     - [1]
     - ``QACTIVE``
     - Current value of ``o_qactive``. A read always returns 1 here, because
       the read is itself an APB access, which raises ``o_qactive``.
   * - ``CONFIG``
     - [3:0]
     - ``ENGINES``
     - Number of soft engines in the build (1 or 2). The other bits read 0.

A later status write error overwrites ``ERR_ADDR`` and ``ERR_INFO``.

Queue registers
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 12 16 56

   * - Register
     - Bits
     - Field
     - Description
   * - ``QCTRL``
     - [0]
     - ``ENABLE``
     - Software enable. Cleared by the block when an abort finishes.
   * -
     - [1]
     - ``ABORT``
     - Writing 1 aborts the queue. Reads 0.
   * -
     - [11:8]
     - ``SIZE_LOG2``
     - Ring size is 2^SIZE_LOG2 entries, 2 to 12, reset 2
   * - ``QSTATUS``
     - [1:0]
     - ``STATE``
     - 0 DISABLED, 1 RUNNING, 2 ABORTING, 3 ERROR
   * -
     - [2]
     - ``DRAINED``
     - The queue holds no fetched descriptor, no job in flight and no
       pending status write
   * -
     - [31:16]
     - ``DRAIN_COUNT``
     - Jobs after the failed record that finished since the queue entered
       ERROR. ``CONS`` never moves past their records. Cleared when the queue
       enters ERROR.
   * - ``DESC_BASE``
     - [31:5]
     - ``BASE``
     - Descriptor ring base, 32-byte aligned. Bits [4:0] read 0.
   * - ``STAT_BASE``
     - [31:4]
     - ``BASE``
     - Status ring base, 16-byte aligned. Bits [3:0] read 0.
   * - ``PROD``
     - [11:0]
     - ``INDEX``
     - Producer index, stored masked to the ring size
   * - ``CONS``
     - [11:0]
     - ``INDEX``
     - Consumer index, maintained by the block. A write, allowed only while
       DISABLED, is stored masked to the ring size.

A write that changes ``SIZE_LOG2`` masks ``PROD`` and ``CONS`` to the new ring
size, so you must write both after a size change.

Profile registers
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 12 18 54

   * - Register
     - Bits
     - Field
     - Description
   * - ``PCODE``
     - [8:0]
     - ``N``
     - Code length n, 16 to 255, or 256 with ``EXT``. Reset 255.
   * -
     - [9]
     - ``EXT``
     - Singly extended code, set exactly when n = 256. Reset 0.
   * -
     - [21:16]
     - ``CHECK``
     - Check symbol count d-1, 2 to 32. Reset 32.
   * -
     - [31:24]
     - ``FIRST_ROOT``
     - First generator root exponent b. Reset 0.
   * - ``PPUNCT``
     - [31:0]
     - ``PUNCT``
     - Bit i set holds check symbol i (position k+i) back from the first
       transmission. Bits at and above ``CHECK`` must be 0. Reset 0.
   * - ``PPOLICY``
     - [1:0]
     - ``POLICY``
     - 0 hard only, 1 soft on hard failure, 2 soft always, 3 invalid. Reset 1.
   * -
     - [7:4]
     - ``ERASE_THRESH``
     - The hard path erases a received symbol whose reliability is below this
       value. 0 erases nothing. Reset 0.
   * -
     - [28:16]
     - ``ACCEPT``
     - Acceptance limit of every soft candidate in generalized-distance
       units. Reset 0.
   * - ``PSTATUS``
     - [0]
     - ``VALID``
     - The profile passes every check
   * -
     - [7:4]
     - ``FAIL``
     - First failing check, 0 when valid

``PSTATUS`` always reflects the current contents of the other three
registers. The checks run in this order and ``FAIL`` names the first that
fails:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - FAIL
     - Check
   * - 1
     - n is outside 16 to 256
   * - 2
     - ``EXT`` is 1 with n other than 256, or 0 with n = 256
   * - 3
     - d-1 is outside 2 to 32
   * - 4
     - k = n - (d-1) is less than 1
   * - 5
     - ``PUNCT`` has a bit set at or above d-1
   * - 6
     - ``POLICY`` is 3

You can write a profile at any time. A job takes a copy of its profile when
the block accepts its descriptor, and the job uses only that copy. A job
accepted between two of your writes to the same profile sees the registers as
they stand at its acceptance, which can be a mix of old and new values, so
change a profile only while no job that names it can be accepted.


Codes and positions
-------------------

The field is GF(2^8) with polynomial x^8+x^4+x^3+x^2+1 (0x11D) and alpha =
0x02. A profile gives n, the check count d-1, k = n-(d-1) and the first root
b. Codewords are systematic and equal reedsolo's with ``fcr = b``, prime
polynomial 0x11D and generator 2. The generator has the roots alpha^b to
alpha^(b+d-2).

Let n' = min(n, 255). Position t counts in transmission order, data first.
Data symbol j is position j (j < k) and check symbol i is position k+i
(i < d-1). For t < n', position t is the coefficient of x^(n'-1-t) in the
codeword polynomial r(x). Its error-locator number is X_t = alpha^(n'-1-t)
and its location in the evaluation form of the soft engine is z_t =
alpha^-(n'-1-t). The syndromes are S_j = r(alpha^(b+j)) for j = 0 to d-2.

For n = 256, positions 0 to 254 form the cyclic code whose generator has the
d-2 roots alpha^b to alpha^(b+d-3), and position 255 is the extension symbol.
It is the last check symbol (mask bit d-2) and equals the cyclic part
evaluated at alpha^(b+d-2). Its location is z = 0. With r_cyc the cyclic part
and r_ext the extension symbol, the syndromes are S_j = r_cyc(alpha^(b+j)) for
j < d-2 and S_(d-2) = r_cyc(alpha^(b+d-2)) + r_ext. The extension symbol
therefore enters only the last syndrome.

Example with the extension
~~~~~~~~~~~~~~~~~~~~~~~~~~

Take RS(256,254) with b = 0 (``N`` = 256, ``EXT`` = 1, ``CHECK`` = 2). The
cyclic part has the single root alpha^0, so check symbol 0 (position 254)
makes the sum of positions 0 to 254 zero. The extension (position 255) is the
cyclic part evaluated at alpha^1. The data word holds 0x10, 0x20, 0x30 and
0x40 at positions 0 to 3 and zero elsewhere.

.. list-table::
   :header-rows: 1
   :widths: 14 14 36 36

   * - Position
     - Symbol
     - X_t
     - z_t
   * - 0
     - 0x10
     - alpha^254 = 0x8E
     - alpha^1 = 0x02
   * - 1
     - 0x20
     - alpha^253 = 0x47
     - alpha^2 = 0x04
   * - 2
     - 0x30
     - alpha^252 = 0xAD
     - alpha^3 = 0x08
   * - 3
     - 0x40
     - alpha^251 = 0xD8
     - alpha^4 = 0x10
   * - 4 to 253
     - 0x00
     -
     -
   * - 254
     - 0x40
     - alpha^0 = 0x01
     - alpha^0 = 0x01
   * - 255
     - 0x42
     - none
     - 0

The syndromes of this codeword are S_0 = S_1 = 0. Adding 0x5A to position 2
gives S_0 = 0x5A and S_1 = 0x4C, and S_1/S_0 = 0xAD = X_2. Adding 0x33 to the
extension instead gives S_0 = 0 and S_1 = 0x33. The first d-2 syndromes then
show no error in the cyclic part, and the last one is the extension's error
value.

Example with puncturing
~~~~~~~~~~~~~~~~~~~~~~~

Take RS(20,16) with b = 1, ``CHECK`` = 4 and ``PUNCT`` = 0x8, so check symbol
3 (position 19) is held back. The generator is x^4 + 0x1E x^3 + 0xD8 x^2 +
0xE7 x + 0x74. For the data 0x01, 0x02 ... 0x10 the check symbols are 0x77,
0x5A, 0x23 and 0x76. ENCODE writes 19 bytes (the data, then 0x77, 0x5A, 0x23)
and RELEASE with ``MASK`` = 0x8 writes the single byte 0x76.

Suppose the received first transmission has 0x07 added at position 5 and the
reliabilities are 15 everywhere except position 5 (2), position 9 (2) and
position 12 (7). With the held-back position inserted as 0 the syndromes are
0x0F, 0x3E, 0x5A and 0xF8. Under policy 1 the hard path erases position 19
(s = 1), finds one error (2e+s = 3 <= 4) and completes CORRECTED with
``ERRORS`` 1 and ``ERASURES`` 1. Under policy 2 the Newton order ends with
positions 12, 5, 9 and 19, which form the tail. Attempt m = 2 erases
positions 9 and 19 and corrects position 5, while attempt m = 4 would leave
s = 0 below the one held-back position and is not made. The result is
CORRECTED_SOFT with ``ERRORS`` 1, ``ERASURES`` 2 and ``GD`` 53 (8 from
position 12, 13 from position 9, 17 from position 5, 15 from position 19).


Descriptors
-----------

A descriptor is 32 bytes, four little-endian 64-bit words. Entry i of a ring
is at ``DESC_BASE + 32*i``.

.. list-table::
   :header-rows: 1
   :widths: 10 12 14 64

   * - Word
     - Bits
     - Field
     - Description
   * - 0
     - [3:0]
     - ``OP``
     - 1 ENCODE, 2 RELEASE, 3 DECODE, 4 RESUME
   * - 0
     - [6:4]
     - ``PROFILE``
     - Profile index. A RESUME must also name a valid profile, but it runs
       with the profile copy in its context.
   * - 0
     - [7]
     - ``PARK``
     - DECODE only. Park the word in ``CONTEXT`` if it fails.
   * - 0
     - [11:8]
     - ``CONTEXT``
     - Context for DECODE with ``PARK`` and for RESUME, 0 otherwise
   * - 0
     - [15:12]
     - reserved
     - Must be 0
   * - 0
     - [31:16]
     - ``USER_TAG``
     - Copied to the status record
   * - 0
     - [63:32]
     - ``MASK``
     - RELEASE: check symbols to emit. RESUME: check symbols carried. 0
       otherwise.
   * - 1
     - [63:0]
     - ``SRC``
     - Input buffer address
   * - 2
     - [63:0]
     - ``REL``
     - Reliability buffer address for DECODE and RESUME, 0 otherwise
   * - 3
     - [63:0]
     - ``DST``
     - Output buffer address

Every address must have bits [63:32] zero. Buffers may start at any byte and
may cross 4 KB boundaries. Byte j of a buffer is at address base+j. A
reliability byte carries the reliability (0 least, 15 most reliable) in its
low nibble, and its high nibble is ignored.

Operations
~~~~~~~~~~

Let h = popcount(``PUNCT``) of the job's profile copy and w =
popcount(``MASK``).

.. list-table::
   :header-rows: 1
   :widths: 12 30 18 40

   * - OP
     - ``SRC``
     - ``REL``
     - ``DST``
   * - ENCODE
     - k data bytes, position order
     - unused
     - n-h bytes: positions 0 to n-1 in order, held-back check symbols left
       out
   * - RELEASE
     - k data bytes, position order
     - unused
     - w bytes: the check symbols named by ``MASK``, in position order
   * - DECODE
     - n-h received symbols in position order, held-back positions left out
     - n-h bytes, one per ``SRC`` byte
     - k data bytes, written only for OK, CORRECTED or CORRECTED_SOFT
   * - RESUME
     - w received check symbols in position order
     - w bytes, one per ``SRC`` byte
     - k data bytes, written only for OK, CORRECTED or CORRECTED_SOFT

``DST`` must not overlap any buffer that the block reads while the job is in
flight, nor either ring. The content of ``DST`` is undefined after a job that
completes with any result other than those listed above, because a job that
fails on an error or an abort may have written part of it.

Malformed descriptors
~~~~~~~~~~~~~~~~~~~~~

The block checks a descriptor when it accepts it. The first failing check,
in the order of the table, gives the result MALFORMED with that reason in
``DETAIL``. A malformed descriptor moves no data.

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - Code
     - Reason
     - Condition
   * - 0x01
     - ``MAL_OPCODE``
     - ``OP`` is not 1 to 4
   * - 0x02
     - ``MAL_RESERVED``
     - Bits [15:12] set, ``PARK`` on an op other than DECODE, ``CONTEXT``
       nonzero on ENCODE, RELEASE or DECODE without ``PARK``, ``MASK`` nonzero
       on ENCODE or DECODE, or ``REL`` nonzero on ENCODE or RELEASE
   * - 0x03
     - ``MAL_PROFILE``
     - The named profile is not valid (``PSTATUS.VALID`` is 0)
   * - 0x04
     - ``MAL_ADDRESS``
     - Bits [63:32] of ``SRC``, ``REL`` or ``DST`` are not zero
   * - 0x05
     - ``MAL_MASK_EMPTY``
     - RELEASE or RESUME with ``MASK`` = 0
   * - 0x06
     - ``MAL_MASK_NOT_HELD``
     - RELEASE whose ``MASK`` names a bit at or above d-1 or a check symbol
       that the profile does not hold back
   * - 0x07
     - ``MAL_RESUME_MASK``
     - RESUME whose ``MASK`` names a position that its context does not still
       hold back. Given by the context check, after the checks above, and
       only when the context is parked by the job's queue.


Status records
--------------

A status record is 16 bytes, two little-endian 64-bit words, written at
``STAT_BASE + 16*i`` for the descriptor at ring index i. It is written in one
burst of two beats with every strobe set.

.. list-table::
   :header-rows: 1
   :widths: 10 12 16 62

   * - Word
     - Bits
     - Field
     - Description
   * - 0
     - [7:0]
     - ``RESULT``
     - Result code
   * - 0
     - [15:8]
     - ``DETAIL``
     - Malformed reason for MALFORMED, 0 otherwise
   * - 0
     - [31:16]
     - ``USER_TAG``
     - From the descriptor, 0 for DESC_READ_ERR
   * - 0
     - [39:32]
     - ``ERRORS``
     - Non-erased positions corrected
   * - 0
     - [47:40]
     - ``ERASURES``
     - Erased positions in the decode used, saturating at 255
   * - 0
     - [51:48]
     - ``CONTEXT``
     - The descriptor's ``CONTEXT`` for DECODE with ``PARK`` and RESUME, 0
       otherwise
   * - 0
     - [52]
     - ``SOFT``
     - The soft path made the decision
   * - 0
     - [53]
     - ``PARKED``
     - The word was parked (RESULT is FAILED_PARKED)
   * - 0
     - [63:54]
     - reserved
     - 0
   * - 1
     - [15:0]
     - ``GD``
     - Generalized distance of the accepted soft candidate, 0 otherwise
   * - 1
     - [31:16]
     - ``DESC_INDEX``
     - Ring index of the descriptor
   * - 1
     - [63:32]
     - reserved
     - 0

``ERRORS``, ``ERASURES``, ``SOFT`` and ``GD`` are 0 for every result other
than OK, CORRECTED and CORRECTED_SOFT. The exception is ``SOFT``, which is 1
on FAILED and FAILED_PARKED when the soft path made the decision.

Result codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Result
     - Meaning
   * - 0x00
     - OK
     - ENCODE or RELEASE done, or DECODE with every syndrome zero. The
       received data is copied to ``DST``. ``ERRORS`` is 0 and ``ERASURES``
       is the number of erased positions.
   * - 0x01
     - CORRECTED
     - The hard path corrected the word and wrote the data
   * - 0x02
     - CORRECTED_SOFT
     - The soft path accepted a candidate and wrote its data, even when no
       symbol changed
   * - 0x03
     - FAILED
     - No decision. Nothing is written to ``DST``.
   * - 0x04
     - FAILED_PARKED
     - No decision, and the word is parked in ``CONTEXT``
   * - 0x10
     - MALFORMED
     - The descriptor failed a check, reason in ``DETAIL``
   * - 0x11
     - DESC_READ_ERR
     - The descriptor read got an error response
   * - 0x12
     - DATA_READ_ERR
     - A read of ``SRC`` or ``REL`` got an error response
   * - 0x13
     - DATA_WRITE_ERR
     - A write to ``DST`` got an error response
   * - 0x14
     - ABORTED
     - The queue was aborted before the job finished
   * - 0x15
     - CTX_NOT_FREE
     - DECODE with ``PARK`` named a context that is not free, or RESUME
       named a context that is not parked by this queue
   * - 0x16
     - CTX_EXPIRED
     - RESUME met an expiry or a release of its context in the same cycle

An AXI response other than OKAY (EXOKAY, SLVERR or DECERR) counts as an
error. When several results apply to one job, the first in this order is
reported: DESC_READ_ERR, MALFORMED, CTX_NOT_FREE and CTX_EXPIRED, ABORTED,
DATA_READ_ERR, DATA_WRITE_ERR, then the decode result.


Hard-decision decoding
----------------------

The hard path decodes a DECODE job whose profile copy has policy 0 or 1. The
erased positions are the held-back positions, which enter as symbol 0, and
every received symbol whose reliability is below ``ERASE_THRESH``. Let s be
their number. The rules apply in this order:

1. If every check symbol is held back (h = d-1), the hard path fails.
2. If every syndrome is zero, the result is OK. The received data is copied
   to ``DST`` unchanged with ``ERRORS`` 0 and ``ERASURES`` s. This holds even
   when s reaches or exceeds d-1 through the threshold.
3. If s > d-1, the hard path fails.
4. If s = d-1, the hard path fails, because no check is left to confirm a
   correction.
5. Otherwise an errors-and-erasures Berlekamp-Massey run gives the errata
   locator of degree v and register length L, counting erasures. The hard
   path fails unless all of these hold:

   * the locator has exactly v distinct roots among the n valid locations,
     and v = L,
   * 2e+s <= d-1, where e = v - s is the number of errors,
   * every root at a non-erased position has a nonzero error value.

   A root at an erased position may have error value 0, which means the
   erased symbol was right.

6. On success the result is CORRECTED with ``ERRORS`` e and ``ERASURES`` s.

For n = 256 the extension symbol enters only S_(d-2). When the first d-2
syndromes already determine the locator, the extension's error value is the
final discrepancy.

Apart from rules 1 and 4, these rules make the hard path a bounded-distance
decoder. It returns the unique codeword that differs from the received word
in e non-erased positions with 2e+s <= d-1, and it fails exactly when no such
codeword exists. A reference model can therefore check a hard result without
reproducing the Berlekamp-Massey run.

When the hard path fails, a job with policy 1, or any DECODE with ``PARK``,
goes to the soft path. A job with policy 0 and no ``PARK`` completes FAILED.
With policy 2 the hard decision is not used and every DECODE goes to the soft
path.

A RESUME whose profile copy has policy 0 or 1 gets the hard decision of the
combined word, exactly as a fresh DECODE with ``PARK`` of that word would. The
erased positions are every received symbol, from the first transmission or
from any RESUME, whose reliability is below ``ERASE_THRESH`` of the profile
copy, and the positions still held back after this RESUME, and h in rule 1
is their number. When the hard decision succeeds, its result (OK or
CORRECTED) is the job's result. When it fails, the soft decision of the
combined word in the RESUME order decides the job. A RESUME with policy 2 is
decided by the soft path alone.


Soft-decision decoding
----------------------

The soft path follows Sorger, "A New Reed-Solomon Code Decoding Algorithm
Based on Newton's Interpolation", IEEE Trans. IT 39(2), 1993, sections V and
VI. It does not use ``ERASE_THRESH``.

Newton order
~~~~~~~~~~~~

Every position gets a place in the Newton order. The received positions come
first, most reliable first, and equal reliabilities are taken in increasing
position. The h held-back positions follow in increasing position. The tail
is the last d-1 places of this order.

For a RESUME the order is the old order of the received positions, then the
newly received check symbols sorted among themselves by the same rule, then
the positions still held back. A RESUME is not re-sorted as a whole.

Attempts
~~~~~~~~

Attempt m uses the first m key equations of the tail and erases the last s =
d-1-m places of the order, for m = 0, 2, 4 and so on, while s is at least h,
the number of positions still held back. For even d-1 the erasure counts are
0, 2 ... d-1, and for odd d-1 they are 1, 3 ... d-1. The attempt m = 0 (s =
d-1) always exists.

An attempt with s < d-1 yields a valid candidate when all of these hold:

* 2e+s <= d-1, where e is the degree of its error locator,
* the error locator has exactly e roots among the non-erased positions,
* the corrected word has every syndrome zero.

For n <= 255 such a candidate equals the result of reedsolo's
errors-and-erasures decoder with the same s positions erased.

The attempt with s = d-1 is the codeword that agrees with the received word
on the k most reliable positions. It always exists and leaves no check, so it
is considered only when no other attempt yields an accepted candidate.

A valid candidate, and the d-1 candidate, is accepted only under the
acceptance limit. The limit applies to every attempt, not only to the d-1
attempt, because an attempt that erases many symbols finds a codeword for
most random words, so a check on 2e+s alone cannot flag too many errors.
With d-1 = 32 and s = 30 about seven words in eight find one (868 of 1,000
random RS(255,223) words in ``make model-figures``).

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - ``ACCEPT``
     - A candidate is accepted when
   * - 0 (reset)
     - GD < 15d (Forney's bound)
   * - 0x1FFF
     - always
   * - any other v
     - GD < v

Decision
~~~~~~~~

Among the accepted candidates the block takes the one with the lowest
generalized distance, and a tie goes to the larger m. The result is
CORRECTED_SOFT with ``ERRORS`` the number of non-erased positions changed,
``ERASURES`` the s of the chosen attempt and ``GD`` its distance. If no
candidate is accepted, the result is FAILED, or FAILED_PARKED when the job
parks.

Generalized distance
~~~~~~~~~~~~~~~~~~~~

For a candidate c, the received hard word y and the reliabilities r (0 to 15),
GD is the sum over the n positions of:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Position
     - Contribution
   * - received, c_t = y_t
     - 15 - r_t
   * - received, c_t differs from y_t
     - 15 + r_t
   * - held back
     - 15

Forney's bound d becomes 15d in these units. GD is at most 7,680.

Choosing the acceptance limit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The requirements ask for two things that conflict. Soft decoding must
correct every pattern with 2e+s < d at some attempt, and too many errors must
be flagged as a failure. A word whose errors all lie in the tail, more of
them than any other attempt can handle, is corrected only by the d-1
attempt, and that attempt cannot tell such a word from one with too many
errors.

GD is counted in units of 1/15 of a symbol, and every received symbol adds
15 - r even when it is right. The reliabilities come from the inner decoder,
whose scale the block cannot know. With the 4-bit quantizer of the Bethel-RS
Test Plan, section Channel, a correctly decoded RS(255,223) word at a
realistic channel point has a GD several times Forney's bound of 15d, so at
the reset value of ``ACCEPT`` the soft path corrects few words there. You
must program ``ACCEPT`` for the soft path to correct most words at such
channel points.

No setting makes the decision a bounded-distance decoder. An attempt that
erases many symbols can find a wrong codeword whose GD is lower than that of
the transmitted one, because changing unreliable symbols costs little, and
the decision then takes the wrong codeword. Every attempt's candidate is
exact, so this happens only where the distance measure itself prefers the
other codeword.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - ``ACCEPT``
     - Gain
     - Cost
   * - 0 (reset)
     - No two codewords can both be under Forney's bound, so the decision
       is unique, and a wrong codeword is accepted only when the channel has
       brought the word within the bound of it.
     - Few words are corrected unless the reliabilities are high. Too many
       errors are flagged as FAILED, and a DECODE with ``PARK`` parks.
   * - v between 15d and 0x1FFF
     - Every word whose best candidate has GD below v is corrected.
     - A word with too many errors is written out as CORRECTED_SOFT whenever
       a wrong candidate has GD below v, more often the larger v is.
   * - 0x1FFF
     - Every pattern with 2e+s < d at some attempt gives the transmitted
       codeword as that attempt's candidate, and it is written out unless
       another candidate has a lower GD.
     - A soft decision never fails. Too many errors are written out as
       CORRECTED_SOFT, and a DECODE with ``PARK`` never parks.

Choose v from the GD of correctly decoded words on your channel, above most
of them and as far below the GD of wrong candidates as the channel allows.


Contexts
--------

The block has 16 contexts. A context is free, busy (owned by one job in
flight) or parked (owned by one queue, with its timer running).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Outcome
   * - DECODE with ``PARK`` accepted
     - The context must be free. It becomes busy, owned by the job's queue.
       Otherwise the job completes CTX_NOT_FREE and moves no data.
   * - Its job succeeds, or fails with no held-back position left
     - The context becomes free after its status record
   * - Its job fails with held-back positions left
     - FAILED_PARKED. The context becomes parked after its status record,
       and its timer starts.
   * - RESUME accepted
     - Compare-and-set. A context that is parked and owned by the job's
       queue becomes busy and its timer stops. A context that expired or was
       released since it was parked by this queue, including in the same
       cycle, gives CTX_EXPIRED. Anything else gives CTX_NOT_FREE.
   * - DECODE with ``PARK`` or RESUME accepted while its context is busy
       and the block has started the status write of the job that owns it
     - The claim is held until that write is answered and the context is
       parked or freed. The claim is then decided as above on that state.
   * - RESUME ``MASK`` not a subset of the positions still held back
     - MALFORMED with ``MAL_RESUME_MASK``. The context stays parked and its
       timer keeps running.
   * - RESUME succeeds, or fails with no held-back position left
     - The context becomes free after its status record
   * - RESUME fails with held-back positions left
     - FAILED_PARKED, and the context is parked again after its status
       record, with a new timer
   * - Job holding a context completes DATA_READ_ERR or DATA_WRITE_ERR
     - The context becomes free after its status record
   * - Job holding a context is aborted, drains without a status write, or
       its status write fails
     - The context becomes free
   * - Timer reaches ``CTX_TIMEOUT`` (nonzero)
     - The context becomes free and ``IRQ_STATUS.CTX_EXPIRED`` is set
   * - ``CTX_RELEASE`` names it
     - A parked context becomes free. A free or busy context is not changed.

A context that a status record frees or parks changes state in the cycle
``DONE[q]`` is set for that record, and its timer starts then. A
``CTX_RELEASE`` written after you have seen ``CONS`` move past the record
finds the context parked.

A RESUME must be posted to the queue that parked the context. You can post
it as soon as the FAILED_PARKED status record is in memory. In the same way,
a DECODE with ``PARK`` can name a context again as soon as the status record
of the context's last job is in memory, when that job succeeded or failed
with no held-back position left. The block writes the record before it parks
or frees the context, so it holds a claim that meets the context in that
window until the context is parked or freed. A claim that the block accepts before it
starts the status write of the owning job completes CTX_NOT_FREE at once,
because the record cannot be in memory yet.

A held claim stops only its own queue. The block sets the held descriptor
aside, and the later descriptors of that queue wait behind it, while the
descriptors of the other queues are checked, claimed and issued. The held
descriptor stays the oldest of its queue and is picked again by the usual
strict priority as soon as the context is parked or freed. The claim is therefore
decided in the first cycle the context is parked or free when no
higher-priority queue has a descriptor to accept and the block is not still
accepting another job. Otherwise it is decided later, and a context parked
with a short ``CTX_TIMEOUT`` can expire before then. Per-queue order and the
rule that a context has one owner hold as for any other claim.

The timer counts core clock cycles from the cycle the context is parked.
The count is 1 in that first cycle. It expires when the count reaches the
current value of ``CTX_TIMEOUT``, so a write that lowers the register below
the count expires the context at once (while the core clock is stopped, as
soon as it runs again).
Your testbench must allow the expiry up to 2 cycles late. The timer stops
while the Q-Channel has the core clock stopped.

A parked context holds the job's profile copy, the received word and its
reliabilities, the held-back set, the Newton order of the tail with its
reliabilities, the syndromes and the sum of the received reliabilities. It
also holds the state of its last soft pass (the starting values of the tail,
the body rows, the step and checkpoint counts, and the head roots of every
candidate), so a RESUME runs only the steps that the new symbols add. A
RESUME runs with this profile copy, whatever the profile registers hold by
then. Its status and data equal those of a fresh DECODE with ``PARK`` of the
combined word under that profile copy, with the soft decision taken in the
RESUME order given above (see Hard-decision decoding for the hard decision
of a RESUME). An abort leaves parked contexts of the queue parked.

A RESUME's symbols and reliabilities are taken at the input rate into its
context's own slot of the word store, and its request then waits for the
soft engine of its context as a word that failed hard does, under the same
priority rule.
The input stream therefore never waits for a RESUME's soft pass, and jobs
behind a RESUME on any queue flow on. With policy 0 or 1 the soft pass runs
beside the hard decision and is dropped when the hard decision succeeds, so
a RESUME that the hard path corrects still takes one soft pass of its
engine's time, which delays the soft words queued behind it on that engine.


Soft engines
------------

The block has one or two soft engines, and ``CONFIG.ENGINES`` gives their
number N. Each engine runs soft passes of its own, so at two engines two
words can be in soft decoding at once. The contexts decide where a word
runs.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Job
     - Engine of its soft pass
   * - DECODE with ``PARK`` in context c
     - engine c mod N
   * - RESUME of context c
     - engine c mod N
   * - DECODE without ``PARK``
     - either engine

A context's soft state is kept by its engine, so every pass of a context
runs on that engine. At two engines the even contexts belong to engine 0 and
the odd ones to engine 1. A word that waits for its engine is not moved to
the other engine, even when that one is idle, while words without a context
go to the engine with less work. Among the words that an engine may run, the
highest-priority queue comes first and the oldest word of that queue next,
and a more urgent word takes the place of one that waits but has not
started. A word has started once its engine has taken it, which an engine
does whenever its first stage is free, so words that an engine has already
taken finish before a more urgent one.

You spread parked words over the engines by the contexts you choose. Words
parked in contexts 0, 1, 2 and 3 put two on each engine, and their RESUMEs
run side by side. Words parked in contexts 0, 2, 4 and 6 all run on engine 0,
and their RESUMEs run one after the other while engine 1 serves only words
without a context. To keep both engines busy with parked words, give
successive parked words an even and an odd context. With one engine every
context belongs to engine 0.

The soft passes of different engines finish in any order. A short word can
finish on one engine while a long word of the same queue, posted before it,
still runs on the other, and the short word's ``DST`` can then be written
first. The status records of each queue are still written in descriptor
order (see Jobs), so ``CONS`` and ``DONE[q]`` behave as with one engine.


Queues
------

Rings
~~~~~

Each queue has a descriptor ring and a status ring of 2^SIZE_LOG2 entries.
``PROD`` and ``CONS`` are ring indices. The queue is empty when ``PROD`` =
``CONS``, and it holds (``PROD`` - ``CONS``) mod size entries. You must keep at
most size-1 entries posted and only move ``PROD`` forward. Write the
descriptors to memory before you write ``PROD``.

The block reads each posted descriptor once, in ring order, with one 4-beat
burst. It reads only the entries from ``CONS`` up to, but not including,
``PROD``. ``CONS`` moves past
a descriptor only when the write response of its status record has returned
without error, at most 3 cycles after that response, and ``DONE[q]`` is set
in the next cycle. When you see ``DONE[q]`` set, ``CONS`` already includes
that record.

Jobs
~~~~

Queue 0 has the highest priority. When the block picks the next job to
issue, it takes the oldest fetched descriptor of the highest-priority queue
that has one. Each queue has at most 2 descriptors fetched and not yet
accepted, besides one whose claim is held (see Contexts). The block has 16 job tags and one queue holds at most 13 of them,
so every other queue can always get a tag. A descriptor is accepted (checked,
given a tag and a profile copy, and its context claimed) when it is issued.
Descriptor read errors, malformed descriptors and failed context claims
complete without moving data.

Status records of one queue are written in descriptor order, and up to 4 may
be outstanding. Across queues the order is free. A status record is
written only after every data write of its job has been answered.

Queue states
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - State
     - Behaviour
   * - DISABLED
     - Nothing is fetched. Setting ``ENABLE`` starts fetching at ``CONS`` and
       moves to RUNNING.
   * - RUNNING
     - Descriptors are fetched and jobs issued. Clearing ``ENABLE`` stops
       fetching. The descriptors already fetched complete normally with their
       status records, and the queue moves to DISABLED when it has drained.
       Setting ``ENABLE`` again before then resumes fetching where it stopped.
   * - ABORTING
     - Entered by writing ``ABORT`` = 1 in RUNNING. Fetching stops. Fetched
       descriptors that were not issued complete ABORTED without being
       checked, except that a failed descriptor read still gives
       DESC_READ_ERR. Issued jobs complete ABORTED, or with their own result
       if they finished first. Every one of them gets its status record. When
       no job is left, ``ENABLE`` is cleared, ``ABORT_DONE[q]`` is set and the
       queue moves to DISABLED.
   * - ERROR
     - Entered when a status write gets an error response. ``QERR[q]`` is
       set, ``ERR_ADDR`` and ``ERR_INFO`` record the failure, and ``CONS``
       stays at the failed record. ERROR takes effect at most 3 cycles after
       the error response. A status record or descriptor read that the queue
       started before then is still written or read, and counts as a record
       already sent or a fetched descriptor. Nothing more is fetched or
       issued. Issued
       jobs finish, including their data writes, but write no status record.
       Fetched descriptors that were not issued are dropped. Each of these
       counts in ``DRAIN_COUNT``, and a context that would park is freed.
       Up to 3 records behind the failed one may already have been sent when
       its error response returns, and these may be written. They count in
       ``DRAIN_COUNT`` as well, and their responses move neither ``CONS`` nor
       the error registers. Once drained, the queue moves to DISABLED when
       ``ENABLE`` is 0.

A descriptor read that the block requested before ``ENABLE`` was cleared or
``ABORT`` was written may still be issued, and its descriptor is then one of
the fetched descriptors. An abort leaves the descriptors that were never
fetched in the ring, with
``CONS`` pointing at the first of them. ``ABORT`` written to a DISABLED queue
changes nothing but sets ``ABORT_DONE[q]`` at once. ``ABORT`` written in ERROR
marks the remaining jobs aborted so they drain sooner. Once they have
drained, ``ENABLE`` is cleared, ``ABORT_DONE[q]`` is set and the queue moves to
DISABLED, with ``QERR[q]`` still set.

To restart a queue in ERROR, write ``ENABLE`` = 0 and wait for DISABLED.
Then write ``CONS`` and the bases as needed and write ``ENABLE`` = 1. The
failed record is at ``CONS``. Each of the ``DRAIN_COUNT`` descriptors after
it either ran, without a record that ``CONS`` passed, or was dropped without
running, so post again those whose results you need.

A descriptor whose read gets an error response completes DESC_READ_ERR with
its status record written, and the queue goes on.


AXI4 manager
------------

The block is an AXI4 manager with 64-bit data and 32-bit addresses. The
constant fields are given in the port table.

* Every burst is INCR with 8-byte beats and 1 to 16 beats, and never crosses
  a 4 KB boundary. How a buffer is split into bursts is otherwise free.
* A read covers only the 8-byte words that hold buffer bytes. Bytes outside
  the buffer are discarded.
* A write sets ``o_wstrb`` only for buffer bytes.
* A descriptor read is one burst of 4 beats at the entry address. A status
  write is one burst of 2 beats at the record address.
* At most 8 read bursts are outstanding, and at most 16 write bursts.
* ``o_rready`` and ``o_bready`` are high in every cycle outside reset,
  because space is reserved before a read is issued.
* A write address is issued only when the data of its burst is ready. The
  write data of a burst may come before, with or after its address, and its
  beats follow without waiting on anything but ``i_wready``.
* ``i_rid`` and ``i_bid`` are ignored. Your interconnect must return
  responses in order, as AXI requires for one ID.

After a read error on ``SRC`` or ``REL`` the job writes to ``DST`` no byte
that depends on data at or after the error, so only an ENCODE can still
write the data bytes that precede it.
Reads of that job that are already issued still complete and their data is
dropped. Whether its later reads are issued is free. After a write error the
job's remaining writes still complete.


Interrupts
----------

``o_irq`` is a level, high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is 1.
You clear a bit by writing 1 to it. Status bits are set whatever
``IRQ_ENABLE`` holds.


Q-Channel
---------

The Q-Channel lets a power controller stop the core clock. The block leaves
reset in the run state (``o_qacceptn`` high, ``o_qdeny`` low), and you must
hold ``i_qreqn`` high while ``i_rst_n`` is low.

.. list-table::
   :header-rows: 1
   :widths: 16 10 12 10 52

   * - State
     - QREQn
     - QACCEPTn
     - QDENY
     - Next
   * - RUN
     - 1
     - 1
     - 0
     - REQUEST when ``i_qreqn`` falls
   * - REQUEST
     - 0
     - 1
     - 0
     - STOPPED if the block is quiescent, otherwise DENIED
   * - STOPPED
     - 0
     - 0
     - 0
     - EXIT when ``i_qreqn`` rises
   * - EXIT
     - 1
     - 0
     - 0
     - RUN once the core clock runs again
   * - DENIED
     - 0
     - 1
     - 1
     - CONTINUE when ``i_qreqn`` rises
   * - CONTINUE
     - 1
     - 1
     - 1
     - RUN when ``o_qdeny`` falls

The block answers a request, and completes an exit or a continue, within 8
cycles of the change of ``i_qreqn``. It is quiescent when no queue in RUNNING
or ABORTING has ``PROD`` different from ``CONS``, no descriptor is fetched, no
job is in flight, no word waits for a soft engine, no soft engine runs a
pass, no AXI transaction is outstanding and no register request for the core
is pending. A soft pass runs until it ends, also when its job has already
completed. Note that a RESUME that the hard path has corrected keeps its
soft pass, queued or running, until its engine drops it, so the block denies
a request during that pass on any engine although the RESUME's status record
is written and every queue has drained.
Parked contexts do not prevent quiescence. In STOPPED
the core clock is gated before ``o_qacceptn`` falls and runs again before it
rises.

``o_qactive`` is high whenever the block is not quiescent or an APB access is
in progress. It comes from a flop and follows these conditions one cycle
later. In STOPPED your reads, and writes to other registers, are served
as usual. A write that the core must act on (``PROD``, ``QCTRL``, ``CONS`` or
``CTX_RELEASE``) waits with ``o_pready`` low, and ``o_qactive`` high, until
the controller raises ``i_qreqn`` and the core clock runs again. It then
completes with its usual wait state.


Requests that meet
------------------

This table gives the outcome wherever two requests can meet on one register,
job or resource in the same cycle, or states that the order is free.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - APB write to a profile in the cycle a job copies it
     - The job gets the value from before the write
   * - W1C of an ``IRQ_STATUS`` bit in the cycle it is set
     - The bit stays set
   * - Status write error in the cycle ``QERR`` is cleared
     - ``QERR`` and ``ERR_INFO.VALID`` stay set, with the new record
   * - ``PROD`` written while the queue fetches
     - The new value takes effect the next cycle. No descriptor is lost or
       read twice.
   * - ``ENABLE`` cleared with jobs in flight
     - Fetching stops. Fetched descriptors and issued jobs complete normally.
   * - ``ABORT`` together with ``ENABLE`` in one write
     - ``ABORT`` acts on the state before the write. A RUNNING queue aborts
       whatever ``ENABLE`` says, and a DISABLED queue only sets ``ABORT_DONE[q]``.
   * - Abort in the cycle a job completes
     - Free. The record holds the job's own result or ABORTED.
   * - Status write error during an abort
     - The queue moves to ERROR. The remaining jobs drain without status
       records. When none is left, ``ENABLE`` is cleared, ``ABORT_DONE[q]``
       is set and the queue moves to DISABLED, with ``QERR[q]`` also set.
   * - Two queues completing together
     - Free between the queues. Each queue keeps its own order.
   * - Two soft engines finishing jobs of one queue out of order
     - The order of their ``DST`` writes is free. Their status records are
       written in descriptor order.
   * - Two jobs claiming one context
     - The claims are taken one at a time in issue order, and the order
       between queues is free. One gets the context and the other completes
       CTX_NOT_FREE.
   * - RESUME in the cycle its context expires or is released
     - The expiry or release wins. The context becomes free and the RESUME
       completes CTX_EXPIRED.
   * - Release and expiry of one context in the same cycle
     - The context becomes free once and ``CTX_EXPIRED`` is set
   * - Release of a busy context
     - Ignored
   * - DECODE with ``PARK`` in the cycle its context is freed without a
       status write (its job drains from a queue in ERROR)
     - The claim sees the context busy and completes CTX_NOT_FREE
   * - Held claim whose context's status write fails
     - The context becomes free. A held DECODE with ``PARK`` gets it, and a
       held RESUME completes CTX_NOT_FREE.
   * - Held RESUME and ``CTX_RELEASE`` or expiry
     - A release written while the claim is held finds the context busy and
       is ignored, and no timer runs. The claim is decided when it is picked
       again, at the earliest in the first cycle the context is parked, and
       completes CTX_EXPIRED only when the context expires or is released
       before or in that cycle.
   * - Abort of the queue of a held claim
     - The claim stays held until the write is answered and is then decided.
       The job completes ABORTED, or with the claim's own failure result, and
       a context that the claim got becomes free.
   * - ``CTX_TIMEOUT`` written while contexts are parked
     - The new value applies to every parked context at once
   * - ``PROD`` written in the cycle the block accepts a quiescence request
     - The request is still accepted. The write is held and raises
       ``o_qactive``, so the controller can wake the block.


Reset
-----

While ``i_rst_n`` is low, no port accepts a transfer:

* ``o_pready`` is low,
* ``o_rready`` and ``o_bready`` are low,
* ``o_awvalid``, ``o_wvalid`` and ``o_arvalid`` are low,
* ``o_qacceptn`` is high and ``o_qdeny`` low,
* ``o_irq`` is low,
* every clock gate is forced open, so every flop sees the reset edges.

The ready outputs take these values in the same cycle and the others at the
first clock edge with ``i_rst_n`` low.

``i_rst_n`` must stay low for at least 8 cycles of ``i_clk``
(RESET_CYCLES_MIN). An APB access in progress when reset asserts is
abandoned. Any AXI transaction outstanding at reset is dropped, so you must
reset the interconnect and memory with the block. After reset every register
holds its reset value, every queue is DISABLED, every context is free and
the memories hold no valid data. The first APB access after reset, even in
the first cycle, is served normally.


Performance
-----------

Each figure is a target that a make target measures on the top-level
testbench. Cycles are cycles of ``i_clk``.

.. list-table::
   :header-rows: 1
   :widths: 28 16 56

   * - Figure
     - Target
     - How it is measured
   * - Hard throughput (``make perf-hard``)
     - >= 0.95 symbols per cycle
     - 200 back-to-back DECODE jobs of RS(255,223), b = 0, policy 1, on one
       queue. Half the words are error-free and half carry 1 to 16 random
       symbol errors. Memory latency is 40 cycles for reads and write
       responses, with no backpressure. The rate is 200 x 255 divided by the
       cycles from the first descriptor read address to the last status write
       response.
   * - Soft latency (``make perf-soft``)
     - <= 1,200 cycles
     - Worst-case RS(255,223) words with policy 1 and the soft engine idle at
       the hard decision, from the last read beat of the job's input to the
       first ``o_awvalid`` of its output (data, or the status record when it
       fails). The set includes the 32 least reliable symbols all in error,
       words that no attempt accepts and jobs of interleaved profiles.
   * - Queued soft latency (``make perf-soft``)
     - reported
     - Two adjacent words that both fail hard, measured the same way. A word
       with q passes ahead of it must finish within (q+1) x 1,200 cycles.
   * - Resume latency (``make perf-resume``)
     - <= 300 cycles
     - RS(255,223) with the last 8 check symbols held back, DECODE with
       ``PARK`` that fails, then RESUME with those 8 symbols and the soft
       engine idle. Measured as for the soft latency, both for RESUMEs whose
       hard decision fails, so that the soft decision stands, and for
       RESUMEs that the hard path corrects.
   * - Toggle ratio (``make perf-toggle``)
     - <= 20%
     - Flop toggles per symbol counted in Verilator over 200 error-free
       RS(255,223) words with policy 1, divided by the same count for the
       same number of words at the use-case-1 channel point with policy 2.
       The soft engine's clock enable must never rise in the first run. The
       ratio against policy 2 on error-free words is reported beside it.
   * - Clock (``make synth``)
     - 64 MHz
     - No negative setup slack at 15.625 ns at the slow corner of IHP SG13G2

The hard path keeps one symbol per cycle only when n is large enough against
d-1. Your tests must check this rule for back-to-back DECODE jobs of one
profile on one queue, with the memory of the hard-throughput test. The block
must take at most max(n, 2(d-1) + 16, 32) cycles per word on average,
counted from the first descriptor read address to the last status write
response, as for the hard throughput. The term 2(d-1) + 16 is the
Berlekamp-Massey stage with its overhead, and 32 covers the descriptor
prefetch at 40 cycles of latency.
