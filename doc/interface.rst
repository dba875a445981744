==================================
Tanager-WCOJ Interface Datasheet
==================================

1 Overview
==========

Tanager-WCOJ is a join engine that runs leapfrog triejoin over CSR adjacency
lists in HBM. The host builds a query plan and a 64-byte descriptor in memory,
writes the descriptor ring's producer index, and collects results from an
output ring and a completion record from the completion ring. Up to four
queries run at once, each in its own query slot.

This datasheet gives what is seen at the block's ports, in its registers and in
memory. A testbench that follows it needs no other document.

2 Clock and reset
=================

The block has one clock, ``clk``, specified at 575 MHz. ``rst_n`` is a
synchronous, active-low reset shared with the AXI peers.

While ``rst_n`` is low, every VALID and READY output of the block is low, and
no port accepts a transfer. This holds from the first cycle of reset, in which
the registers still hold their old values. Reset returns every register to
its reset value, abandons every query and every transaction in flight, and
clears the cache.
Because the AXI peers are reset with the block, no response to a transaction
issued before reset is expected after it. A register access in the first cycle
after ``rst_n`` rises completes normally.

3 Ports
=======

All ports are synchronous to ``clk``. Signals of the four read masters are
packed arrays indexed by port number (``[READ_PORTS-1:0]``).

3.1 Clock, reset and interrupt
------------------------------

The table below lists the global signals.

========== ===== ===== ==================================================
Signal     Dir   Width Description
========== ===== ===== ==================================================
clk        in    1     Clock
rst_n      in    1     Synchronous active-low reset
irq        out   1     Level interrupt, the OR of enabled IRQ_STATUS bits
========== ===== ===== ==================================================

3.2 AXI4-Lite register slave
----------------------------

The register slave is AXI4-Lite with 32-bit data and a 12-bit address
(``s_axil_*``: awvalid, awready, awaddr, awprot, wvalid, wready, wdata, wstrb,
bvalid, bready, bresp, arvalid, arready, araddr, arprot, rvalid, rready, rdata,
rresp). The address and write data channels may arrive in either order. One
write and one read are in progress at a time, and each completes with OKAY or
SLVERR. The protection bits are ignored. Byte strobes are honoured.

3.3 AXI4 read masters
---------------------

Four read masters (``m_axi_ar*``, ``m_axi_r*``) fetch descriptors, plans,
offsets, neighbor lists and label bitmaps. Their fields are listed below.

============== ===== ===== ===============================================
Signal         Dir   Width Description
============== ===== ===== ===============================================
m_axi_arvalid  out   1     Address valid
m_axi_arready  in    1     Address ready
m_axi_arid     out   6     Burst identifier, unique among outstanding bursts of the port
m_axi_araddr   out   48    Byte address, 64-byte aligned
m_axi_arlen    out   8     Beats minus one, 0 to 7
m_axi_arsize   out   3     Always 6 (64 bytes)
m_axi_arburst  out   2     Always 1 (INCR)
m_axi_rvalid   in    1     Read data valid
m_axi_rready   out   1     Read data ready
m_axi_rid      in    6     Burst identifier
m_axi_rdata    in    512   Read data, byte 0 in bits 7:0
m_axi_rresp    in    2     OKAY or EXOKAY, or SLVERR or DECERR for an error
m_axi_rlast    in    1     Last beat of the burst
============== ===== ===== ===============================================

Each port keeps at most 64 bursts outstanding. No burst crosses a 4 KiB
boundary. Beats of different bursts may interleave and return in any order.
RREADY is held low only when the port's landing buffer is full, which happens
only when several ports return lines for one cache bank in the same cycle.

3.4 AXI4 write master
---------------------

One write master (``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``) writes output ring
lines and completion records. Every burst is a single 64-byte beat
(AWLEN = 0, AWSIZE = 6, AWBURST = INCR, WLAST = 1). AWID is the query slot
(0 to 3) for an output ring line and 4 for a completion record. WSTRB is all
ones except on the last line of a query's tuple output, where it covers only
the bytes of complete tuples. BRESP SLVERR or DECERR is a write error.

4 Memory formats
================

Every multi-byte field is little-endian. Addresses are 48-bit byte addresses.
Fields marked *aligned* must be multiples of 64.

4.1 Relations
-------------

A relation is a CSR trie over N source vertices and E neighbor entries. Its
offset array holds N+1 entries of 8 bytes each, and entry k holds in its low 40
bits the position of the first neighbor of vertex k. The upper 24 bits must be
zero. Its neighbor array holds E 32-bit vertex IDs. The list of vertex k is the
positions ``[off[k], off[k+1])``, and it must be strictly increasing. Position
p is stored at byte ``nbr_base + 4p``.

A key at or above N selects an empty list, and no memory is read for it. An
empty relation has N = 0 or E = 0. Vertex 0xFFFFFFFF is an ordinary key. No
value in memory is reserved as a sentinel.

4.2 Descriptor
--------------

The host writes 64-byte descriptors into the descriptor ring. The fields are
listed below. Reserved bytes are ignored.

====== ===== ============ ====================================================
Offset Bytes Field        Description
====== ===== ============ ====================================================
0x00   1     opcode       0x01 (join); any other value is a fault
0x01   1     form         0 tuples, 1 count, 2 grouped count
0x02   1     flags        Bit 0 ordered, bit 1 root range given
0x03   1     nvars        Number of join variables, 1 to 6
0x04   1     nrel         Number of relation records, 1 to 8
0x05   1     plan_lines   Plan length in 64-byte lines, must be 4 + ceil(nvars/2)
0x06   2     tag          Host tag, copied into Q_STATE and the completion record
0x08   8     limit        Maximum number of tuples, 0 for none, tuple form only
0x10   8     root_lo      First root key, at most 2^32 (used when flag bit 1 is set)
0x18   8     root_hi      Root key bound, exclusive, root_lo <= root_hi <= 2^32
0x20   8     plan_addr    Plan address, aligned
0x28   8     out_base     Output ring base, aligned (tuple and grouped forms)
0x30   1     out_log2     Output ring size is 2^out_log2 lines, 1 to 24
0x31   15    reserved
====== ===== ============ ====================================================

Without flag bit 1 the root range is ``[0, 2^32)``. The range is then clipped
to ``[0, N)`` of every relation that an atom with source variable 0 selects.

In count form out_base and out_log2 are ignored and not checked, and the
ordered flag is ignored, so such a query behaves exactly as it would without
the flag.

4.3 Plan
--------

The plan holds nrel relation records of 32 bytes at plan offset 32r, followed
by nvars variable records of 32 bytes at plan offset 256 + 32v. Variables are
numbered in the global variable order, and variable 0 is the root.

The relation record is laid out as below.

====== ===== ========= =======================================================
Offset Bytes Field     Description
====== ===== ========= =======================================================
0x00   8     off_base  Offset array address, aligned
0x08   8     nbr_base  Neighbor array address, aligned
0x10   8     n         Number of source vertices N, at most 2^32
0x18   8     e         Number of neighbor entries E, below 2^40
====== ===== ========= =======================================================

The variable record is laid out as below.

====== ===== ========== ======================================================
Offset Bytes Field      Description
====== ===== ========== ======================================================
0x00   1     natoms     Number of atoms, 0 for variable 0, 1 to 4 otherwise
0x01   1     gt_mask    Bit j set: the key must exceed the key of variable j
0x02   1     lt_mask    Bit j set: the key must be below the key of variable j
0x03   1     ne_mask    Bit j set: the key must differ from the key of variable j
0x04   4     atom[0:3]  Byte i: bits 2:0 relation, bits 6:4 source variable
0x08   1     flags      Bit 0: the variable has a label bitmap
0x09   7     reserved
0x10   8     label_base Label bitmap address, aligned
0x18   8     label_n    Number of bits in the bitmap
====== ===== ========== ======================================================

Atom i of variable v names relation r and source variable s < v. It binds v to
the list of relation r selected by the key of variable s. Mask bits may only
name variables below v. The key k of variable v passes its label bitmap when
k < label_n and bit (k mod 8) of byte k/8 of the bitmap is set. For a
variable without a label bitmap, label_base and label_n are ignored and not
checked.

4.4 Query result
----------------

The result of a query is the set of tuples ``(k0, ..., k(nvars-1))`` such that
for every variable v with atoms, ``kv`` is in the list selected by each of its
atoms, passes its masks and its label bitmap, and ``k0`` lies in the root range
and, for every relation selected by a key of variable 0, below that relation's
N. A binding of any variable s whose key selects an empty list for some later
atom yields no tuple.

4.5 Output ring
---------------

In tuple form the tuples are packed densely as a byte stream, each tuple as
nvars 32-bit keys in variable order, so a tuple takes 4*nvars bytes and may
straddle two lines. Line j of the stream is written at
``out_base + 64*(j mod 2^out_log2)``. OUT_PROD counts the lines written.
The block writes line j only while ``j - OUT_CONS < 2^out_log2``, so a full
ring stalls the query until the host advances OUT_CONS. The last line of a
query is written with byte strobes covering only complete tuples. The order of
tuples is free in unordered mode.

The lines of one query are issued in stream order, and line j is the query's
(j+1)-th write with AWID q. Lines of different queries may interleave.

In count form nothing is written to the output ring, and the count appears in
the completion record and in the COUNT registers.

4.6 Completion record
---------------------

The block writes one 64-byte completion record per descriptor into the
completion ring, at ``cmpl_base + 64*(CMPL_PROD mod 2^CMPL_SIZE)``, and then
advances CMPL_PROD. It waits while the ring is full
(``CMPL_PROD - CMPL_CONS = 2^CMPL_SIZE``).

====== ===== =========== ======================================================
Offset Bytes Field       Description
====== ===== =========== ======================================================
0x00   2     tag         Descriptor tag, 0 when the descriptor read failed
0x02   1     slot        Query slot, or 0xFF for a descriptor fault
0x03   1     status      Status code (section 6.1)
0x04   1     fault       Fault code for status DESC_FAULT, else 0 (section 6.2)
0x05   3     reserved    Zero
0x08   8     count       Count form: the count. Tuple form: tuples written
0x10   8     cycles      CYCLES of the slot (section 5.3)
0x18   8     reads       READS of the slot (section 5.3)
0x20   8     err_addr    Address of the first error, else 0
0x28   4     desc_index  DESC_CONS value of this descriptor
0x2C   4     out_lines   Output lines written, equal to OUT_PROD
0x30   16    reserved    Zero
====== ===== =========== ======================================================

The count and out_lines of a tuple or grouped query cover the lines whose
write answered OKAY. After a write error they cover only the lines before the
failing one, and the count is the number of tuples or group records that end
in those lines. Lines issued after the failing one may still reach memory but
are not counted. With status WRITE_ERROR, err_addr is the address of the
first failing line.

4.7 Result order and LIMIT
--------------------------

Every tuple of the result (section 4.4) is written exactly once, and the
count equals the number of tuples in the result. In unordered mode the order
of tuples, and of group records, is free. In ordered mode (descriptor flag
bit 0) tuples are written in increasing lexicographic order of
``(k0, ..., k(nvars-1))``, and group records in increasing root key order.

A non-zero limit L applies to tuple form only, and a descriptor with a
non-zero limit in count or grouped form is refused with fault LIMIT. When
the result holds L tuples or more, the query writes exactly L of them and
ends with status LIMIT, and otherwise it writes every tuple and ends with OK.
A query whose result holds exactly L tuples therefore ends with LIMIT. The
completion record's count and the slot's COUNT register then read L, and
OUT_PROD counts the lines that hold them. The line in which the L-th tuple
ends is the last line of the query and is written with byte strobes up to
the end of that tuple. In ordered mode the L tuples are the first L in
order, and in unordered mode they are any L tuples of the result.

A query that has reached its limit writes its L tuples before it completes,
which needs ring space. A host abort of such a query while Q_STATE reads 2
or 3 ends it with status ABORTED instead. Output that finds no ring space
after the abort is dropped, the query completes without the host advancing
OUT_CONS, and the completion record's count is the number of tuples
completely written, which is L or fewer. A line already issued on the write
port is still written and counted, so a query aborted just after its last
full line went out ends with ABORTED and a count of L. From state 4 on the
abort is ignored, as for any query whose search has ended, and the query
writes its L tuples and ends with LIMIT.

An ordered query that ends early, with status LIMIT, ABORTED, MEM_ERROR or
WRITE_ERROR, has written a prefix of the order. Its count tuples are the
first count tuples of the result in order, and in grouped form its group
records are those of the count lowest root keys of the result, each with its
full count.

Ordered queries are reordered in a window of result entries shared by the
query slots. The window size is free and cannot be set. It limits only the
speed of ordered queries, never their results.

4.8 Grouped count output
------------------------

In grouped form the query writes one 16-byte group record for every root key
``k0`` that has at least one tuple in the result, packed four to a line in
the output ring as in section 4.5. The record is laid out as below.

====== ===== ========= =======================================================
Offset Bytes Field     Description
====== ===== ========= =======================================================
0x00   4     key       Root key k0
0x04   4     reserved  Zero
0x08   8     count     Number of tuples of the result whose root key is k0
====== ===== ========= =======================================================

The last line of the query is written with byte strobes covering only
complete records. Each root key is reported once, however the work was
divided. The completion record's count field holds the number of group
records written.

5 Registers
===========

Registers are 32 bits wide. A read of an unmapped address, or a write to one,
answers SLVERR. Writes to read-only registers are ignored and answer OKAY. A
read of a 64-bit counter's low word latches its high word, which the next read
of the high word returns.

5.1 Global registers
--------------------

The global registers are listed below.

====== ============ ==== ========== =============================================
Offset Name         Type Reset      Description
====== ============ ==== ========== =============================================
0x000  ID           RO   0x54475743 Block identifier
0x004  VERSION      RO   0x00010000 Major and minor version
0x008  BUILD0       RO   build      LANES [7:0], CTX_PER_LANE [15:8], BLOCK_IDS [23:16], LEVELS [31:24]
0x00C  BUILD1       RO   build      CACHE_KIB [15:0], QUERIES [19:16], ATOMS [23:20], RELATIONS [31:24]
0x010  CTRL         RW   0          Bit 0 ENABLE, bit 1 INVALIDATE (write 1, reads 0)
0x014  STATUS       RO   0          Bit 0 BUSY, bit 1 FATAL, bit 2 INVALIDATING, bits 7:4 slot busy
0x018  IRQ_STATUS   W1C  0          Bit 0 COMPLETION, bit 1 FATAL
0x01C  IRQ_ENABLE   RW   0          Bits 1:0 enable the matching IRQ_STATUS bits
0x020  DESC_BASE_LO RW   0          Descriptor ring base [31:6], bits 5:0 read 0
0x024  DESC_BASE_HI RW   0          Descriptor ring base [47:32] in bits 15:0
0x028  DESC_SIZE    RW   0          Ring holds 2^DESC_SIZE descriptors, 0 to 16
0x02C  DESC_PROD    RW   0          Host producer index (doorbell)
0x030  DESC_CONS    RO   0          Descriptors accepted by the block
0x040  CMPL_BASE_LO RW   0          Completion ring base [31:6]
0x044  CMPL_BASE_HI RW   0          Completion ring base [47:32]
0x048  CMPL_SIZE    RW   0          Ring holds 2^CMPL_SIZE records, 0 to 16
0x04C  CMPL_PROD    RO   0          Completion records written
0x050  CMPL_CONS    RW   0          Host consumer index
====== ============ ==== ========== =============================================

Ring indices are free-running 32-bit counts. Descriptor i sits at
``desc_base + 64*(i mod 2^DESC_SIZE)``. The block fetches descriptor DESC_CONS
while ENABLE is set, DESC_PROD differs from DESC_CONS and a query slot is free.
A descriptor with a fault takes no slot. A descriptor that is accepted takes
the lowest free slot.

INVALIDATE clears the whole cache. It is acted on only while no slot is busy
and is ignored otherwise. STATUS.INVALIDATING is set while the cache is being
cleared, and no descriptor is fetched meanwhile.

5.2 Lane registers
------------------

Lane l has a 64-bit busy counter at 0x100 + 8l (low word) and 0x104 + 8l (high
word). It counts the cycles in which any context of the lane holds work, and it
is cleared only by reset.

5.3 Query slot registers
------------------------

Slot q has the registers below at 0x200 + 0x40q.

====== =========== ==== ===== ================================================
Offset Name        Type Reset Description
====== =========== ==== ===== ================================================
0x00   Q_STATE     RO   0     State [2:0], last status [7:4], tag [31:16]
0x04   Q_ABORT     WO   0     Write 1 to bit 0 to abort the slot's query
0x08   OUT_PROD    RO   0     Output lines written
0x0C   OUT_CONS    RW   0     Host consumer index of the output ring
0x10   CYCLES_LO   RO   0     Cycles of the slot's current or last query
0x14   CYCLES_HI   RO   0
0x18   READS_LO    RO   0     Lines read for the slot's current or last query
0x1C   READS_HI    RO   0
0x20   COUNT_LO    RO   0     Count so far (count form) or tuples written
0x24   COUNT_HI    RO   0
====== =========== ==== ===== ================================================

The slot states are 0 free, 1 loading the plan, 2 running, 3 draining after
an error or abort, 4 flushing output, 5 writing the completion record.

CYCLES, READS and OUT_CONS are cleared when a descriptor takes the slot
(state 1). OUT_PROD and COUNT are cleared, and Q_STATE takes the new tag, when
the query runs (state 2). The registers keep their values after the query
ends, until the slot is reused. A descriptor refused for a fault found in its
plan has held the slot in state 1. CYCLES and READS then hold the cycles and
plan lines of that load, OUT_CONS reads zero, and the other registers keep
the values of the slot's previous query.

CYCLES counts every cycle from the one in which the slot enters state 1
through state 4 and stops when it enters state 5, so once the completion
record is written it equals the record's cycles field. READS counts the lines
read on the read ports for the query, its plan lines included. The descriptor
read counts for no slot, and neither do the plan lines of a descriptor that
takes no slot.

OUT_CONS reads zero while the slot is in state 1, and writes to it are then
ignored. A write while the slot is free is kept until the next descriptor
takes the slot, so a late write meant for an ended query can never move the
consumer index of the next query in that slot. A write made once Q_STATE
shows the new query's tag applies to that query.

5.4 Interrupt and fatal status
------------------------------

IRQ_STATUS.COMPLETION is set one cycle after CMPL_PROD advances, which
happens when a completion record's write response returns OKAY.
IRQ_STATUS.FATAL is set one cycle after STATUS.FATAL rises. A bit that is set in the same cycle as a write of
one to it stays set. ``irq`` is registered and follows the OR of the enabled
IRQ_STATUS bits one cycle later.

STATUS.FATAL is set when a completion record write answers SLVERR or DECERR.
That record is not counted in CMPL_PROD, no later descriptor is fetched, and
no later completion record is written. Only reset clears FATAL.

6 Status and fault codes
========================

6.1 Status
----------

The completion status takes one of the values below.

===== =========== =============================================================
Code  Name        Meaning
===== =========== =============================================================
0     OK          The query finished
1     LIMIT       The query wrote exactly LIMIT tuples and stopped
2     ABORTED     The host aborted the query
3     MEM_ERROR   A read for the query answered SLVERR or DECERR
4     WRITE_ERROR An output line write answered SLVERR or DECERR
5     LIST_ORDER  A list read was not strictly increasing
6     BOUNDS      Offsets decreasing, an offset above E, or upper offset bits set
7     DESC_FAULT  The descriptor or its plan failed validation
===== =========== =============================================================

A query error stops only that query. The first error of a query decides its
status and err_addr.

6.2 Descriptor faults
---------------------

A descriptor that fails validation is answered by a completion record with
status DESC_FAULT, slot 0xFF and one of the fault codes below. When several
checks fail, the lowest code of the checks made is reported.

Some checks need the plan, which is read only when checks 1 to 5 pass and
plan_addr is aligned. These are checks 6 to 8, 14 and 15 and the ALIGN check
of the plan's base addresses. A descriptor read that answers an error is
reported as READ with no other check made. A plan read that answers an error
leaves the checks that need the plan unmade, and READ is then reported
unless a descriptor check with a lower code (9 to 12) failed.

===== ============ ============================================================
Code  Name         Check that failed
===== ============ ============================================================
1     OPCODE       opcode is 0x01
2     FORM         form is 0, 1 or 2
3     NVARS        nvars is 1 to 6
4     NREL         nrel is 1 to 8
5     PLAN         plan_lines is 4 + ceil(nvars/2)
6     ATOM_REL     every atom's relation is below nrel
7     ATOM_SRC     every atom's source variable is below its variable
8     ATOM_COUNT   variable 0 has no atoms, every other variable has 1 to 4
9     RING         out_log2 is 1 to 24 in tuple and grouped forms
10    LIMIT        limit is 0 in count and grouped forms
11    ALIGN        plan_addr, out_base and every base address are aligned
12    RANGE        with flag bit 1, root_lo <= root_hi <= 2^32
13    READ         the descriptor or plan read answered an error
14    MASK         no mask bit names the variable itself or a later one
15    OPENS        no variable is the source of more than four atoms
===== ============ ============================================================

7 Concurrent requests
=====================

The outcome of requests that meet on one resource is given below.

======================================= =======================================
Case                                    Outcome
======================================= =======================================
Two writes of DESC_PROD                 The last value counts; descriptors are taken in ring order
Abort while the query runs or drains    Status ABORTED, unless an error came first
Abort after the search has ended        Ignored; the query completes with its own status
Abort of a free slot                    Ignored
Error and abort in one cycle            The error decides the status
Two queries reading one cache line      Each gets the line; the order is free
Output ring full                        Only that query stalls; others run on
Completion ring full                    Records wait in order; running queries go on
Register writes during a query          Ring base and size registers must not change while ENABLE is set or a slot is busy; the effect otherwise is undefined
INVALIDATE while a slot is busy         Ignored
Abort or error with the ring full       The query completes without the host advancing OUT_CONS. Output that finds no ring space after the abort or error is dropped, and the completion record's count is the number of tuples completely written
Abort after the limit is reached        Status ABORTED while Q_STATE reads 2 or 3, and LIMIT from state 4 on, as section 4.7 gives. Output that finds no ring space after the abort is dropped, and the count is the number of tuples completely written
OUT_CONS write after the query ended    Kept while the slot is free and cleared when the next descriptor takes it. The next query never sees it
Ring full in a query holding all work   A query started later still gets a context and completes, because one idle context is kept for each slot that holds none
Work of one chunk split between lanes   Not visible: every tuple is written exactly once, the count is exact, and the order of section 4.7 holds. A split's work starts only after the output unit has registered the split
List disorder at a split boundary       The query ends with LIST_ORDER, as it would without the split, because the receiving side also checks the ID just before its start
Abort or error while work is split      The query completes as any killed query does. Its open split requests are refused or withdrawn, work in transit between lanes is dropped, and the contexts reserved for it are freed
Split request refused                   Not visible. The work stays with the donor, and the dispatcher may ask again
Slot reused after a split of its query  Not visible. The slot is reused only when every unit is quiet for the old query, which covers every open split request and hand-over, and work carrying an old epoch is dropped
Host write to graph memory in a query   Not allowed. Reads of a changed line may return old or new data until the next INVALIDATE
======================================= =======================================
