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
clears the cache. One cycle of ``rst_n`` low is a complete reset.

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
A query's completion record is written only after the last beat of every
burst read for the query has been accepted, also when the query was ended by
an error or an abort.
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

This layout is the plain format. A relation can instead be stored packed
(section 4.9), which the format field of its relation record selects. One
query can mix plain and packed relations, also among the atoms of one
variable.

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
0x18   5     e         Number of neighbor entries E (lines for a packed relation)
0x1D   1     format    0 plain, 1 packed, any other value is a fault
0x1E   2     reserved
====== ===== ========= =======================================================

The format byte lies in the upper bits of the 8-byte E field of release 1.0,
which had to be below 2^40, so a plan written for that release reads as
plain. A packed relation must have E below 2^34 lines, because the lane
numbers its IDs with 40-bit positions (section 4.9). A plan that breaks
either rule is refused with fault FORMAT.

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
every key ``kv``, ``k0`` included, passes its variable's label bitmap, for
every variable v with atoms, ``kv`` is in the list selected by each of its
atoms and passes its masks, and ``k0`` lies in the root range and, for every
relation selected by a key of variable 0, below that relation's N. A binding
of any variable s whose key selects an empty list for some later atom yields
no tuple.

4.5 Output ring
---------------

In tuple form the tuples are packed densely as a byte stream, each tuple as
nvars 32-bit keys in variable order, so a tuple takes 4*nvars bytes and may
straddle two lines. Line j of the stream is written at
``out_base + 64*(j mod 2^out_log2)``. OUT_PROD counts the lines written.
The block writes line j only while ``j - OUT_CONS < 2^out_log2``, so a full
ring stalls the query until the host advances OUT_CONS. A line that ends
inside a tuple is written only while line j+1 also meets this bound, so such
a ring can stall with one line free. The last line of a query is written with
byte strobes covering only complete tuples. The order of tuples is free in
unordered mode.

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
0x10   8     cycles      CYCLES of the slot (section 5.3), 0 for a descriptor fault
0x18   8     reads       READS of the slot (section 5.3), 0 for a descriptor fault
0x20   8     err_addr    Address of the first error, 0 for none and for a descriptor fault
0x28   4     desc_index  DESC_CONS value of this descriptor
0x2C   4     out_lines   Output lines written, equal to OUT_PROD
0x30   16    reserved    Zero
====== ===== =========== ======================================================

The count and out_lines of a tuple or grouped query cover the lines whose
write answered OKAY. After a write error they cover only the lines before the
failing one, and the count is the number of tuples or group records that end
in those lines. Lines issued after the failing one may still reach memory but
are not counted. With status WRITE_ERROR, err_addr is the address of the
first failing line. With status LIST_ORDER, it is the address of the list
line that showed the fault. With status BOUNDS, it is the address of the
offset line that holds off[k] of the failing pair, also when off[k+1] lies in
the next line and only that entry is at fault.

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

4.9 Packed relations
--------------------

A packed relation keeps the offset array of section 4.1, but its neighbor
array is a sequence of 64-byte lines, and E counts those lines. Entry k of
the offset array holds a line index in the same 40-bit field, so the list of
vertex k is the lines ``[off[k], off[k+1])`` and every list starts on a new
line. Line i is stored at byte ``nbr_base + 64i``. A list with
off[k] = off[k+1] is empty, and no line is read for it.

Each line holds a header and one to four blocks. A block holds 1 to 16 IDs
of the list as its first key in 32 bits, followed by a delta for each later
key, stored as ``key[i] - key[i-1] - 1`` in w bits. The width w is chosen per
block from 0 to 32, so any step between two 32-bit keys fits, and a run of
consecutive IDs takes w = 0. Keys rise from block to block and from line to
line, as in a plain list.

The lane names each ID of a packed list by its position
``line x 64 + block x 16 + slot``, where line is the index in the neighbor
array, block the block of the line (0 to 3) and slot the ID in the block (0
to 15). Positions are not consecutive. The list of vertex k holds positions
from ``64 x off[k]`` up to ``64 x off[k+1]``, exclusive, and the limit of E
below 2^34 keeps every position in 40 bits. Positions are seen only in the
lane's own documents.

4.10 Packed line layout
-----------------------

The 512 bits of a line are numbered as in a plain line, so bit i is bit
(i mod 8) of byte i/8. A field of n bits placed at bit b holds its least
significant bit in bit b and its most significant bit in bit b + n - 1, also
where it crosses a byte boundary. The header takes bits 42:0, as below. A
block's count field holds its number of IDs n less one.

====== ========= ==============================================
Bits   Field     Value
====== ========= ==============================================
2:0    blocks    Number of blocks B, 1 to 4
6:3    count[0]  IDs of block 0 less one, 0 to 15
12:7   w[0]      Delta width of block 0, 0 to 32
16:13  count[1]  IDs of block 1 less one
22:17  w[1]      Delta width of block 1
26:23  count[2]  IDs of block 2 less one
32:27  w[2]      Delta width of block 2
36:33  count[3]  IDs of block 3 less one
42:37  w[3]      Delta width of block 3
====== ========= ==============================================

The count and width of blocks B to 3 are ignored, and an encoder writes them
as zero. Block 0 starts at bit o(0) = 43, and each block starts right after
the one before it, at ``o(j+1) = o(j) + 32 + (n(j) - 1) x w(j)``. The blocks
fit the line when ``o(B) <= 512``. Bits o(B) to 511 are ignored, and an
encoder writes them as zero. Block j is laid out as below, with o = o(j),
w = w(j) and n = n(j).

========================================== ========= ==============================================
Bits                                       Field     Value
========================================== ========= ==============================================
o + 31 : o                                 first     key[0]
o + 32 + i x w - 1 : o + 32 + (i - 1) x w  delta[i]  ``key[i] - key[i-1] - 1``, for i = 1 to n - 1
========================================== ========= ==============================================

The keys of a block are ``key[i] = key[i-1] + delta[i] + 1``, and its last key
is ``key[0] + delta[1] + ... + delta[n-1] + n - 1``.

An encoder fills every block with 16 IDs except the last block of a list and
a block that the line has no room for. It builds each line from the list's
next IDs, one block at a time. A block takes the next 16 IDs, or all that
are left when fewer remain, with the smallest w that holds their deltas.
When that block does not fit the line, the encoder shortens it to the most
IDs that fit, each count with its own smallest w, and closes the line after
it. It closes the line at once when not even one ID fits. A line also closes
after its fourth block and at the end of the list. The decoder does not check
this rule, and only the seek cost of section 4.12 depends on it.

Three lines built by the encoder are given below. The first holds the list
{5, 0xFFFFFFFF}, whose step of 0xFFFFFFFA needs w = 32.

=========== ============= ============
Bits        Field         Value
=========== ============= ============
2:0         blocks        1
6:3         count[0]      1
12:7        w[0]          32
42:13       count, w 1-3  0
74:43       first         5
106:75      delta[1]      0xFFFFFFF9
511:107     unused        0
=========== ============= ============

Block 0 ends at o(1) = 43 + 32 + 1 x 32 = 107, within 512 bits, and its keys
are 5 and 5 + 0xFFFFFFF9 + 1 = 0xFFFFFFFF. Bytes 0 to 13 of the line are
``09 10 00 00 00 28 00 00 00 C8 FF FF FF 07``, and bytes 14 to 63 are zero.

The second holds the run of 40 consecutive IDs 1000 to 1039 as blocks of 16,
16 and 8 IDs, each with w = 0, so the blocks hold their first keys only.

=========== ============= ============
Bits        Field         Value
=========== ============= ============
2:0         blocks        3
6:3         count[0]      15
12:7        w[0]          0
16:13       count[1]      15
22:17       w[1]          0
26:23       count[2]      7
32:27       w[2]          0
42:33       count, w 3    0
74:43       first, 0      1000
106:75      first, 1      1016
138:107     first, 2      1032
511:139     unused        0
=========== ============= ============

The blocks start at 43, 75 and 107 and end at o(3) = 43 + 3 x 32 = 139,
within 512 bits. The header's bits 42:0 read 0x381E07B.

The third holds the 64 even IDs 0 to 126 as four blocks of 16 IDs. Every
step is 2, so every delta is 1 and w = 1, and each block takes
32 + 15 x 1 = 47 bits.

================================ ============= ===================
Bits                             Field         Value
================================ ============= ===================
2:0                              blocks        4
6:3, 16:13, 26:23, 36:33         count[0-3]    15 each
12:7, 22:17, 32:27, 42:37        w[0-3]        1 each
74:43                            first, 0      0
89:75                            deltas, 0     1 each
121:90                           first, 1      32
136:122                          deltas, 1     1 each
168:137                          first, 2      64
183:169                          deltas, 2     1 each
215:184                          first, 3      96
230:216                          deltas, 3     1 each
511:231                          unused        0
================================ ============= ===================

The blocks start at 43, 90, 137 and 184, and o(4) = 43 + 4 x 47 = 231,
within 512 bits. Their last keys are 30, 62, 94 and 126. Four blocks of 16
IDs fit a line up to w = 5 (43 + 4 x (32 + 15 x 5) = 471 bits), and w = 6
would take 531. One block of 16 IDs fits up to w = 29
(43 + 32 + 15 x 29 = 510 bits).

4.11 Packed list errors
-----------------------

The lane checks every packed line that it reads, galloping probes included,
and the first fault ends the query with the status below. The error address
is the address of the line.

=============================================================== ==========
Fault                                                           Status
=============================================================== ==========
A header whose block number is 0 or above 4, whose named        LIST_ORDER
blocks have a width above 32, or whose blocks do not fit
(``o(B) > 512``)
A key above 0xFFFFFFFF, found as a block's last key             LIST_ORDER
A block whose first key is not above the last key of the        LIST_ORDER
block before it in the same line
A line whose first key is not above the key just before the     LIST_ORDER
line, where the lane has read that key for the same iterator
The later of two lines that one seek reads as a pair, whose     LIST_ORDER
first key is not above the last key of the earlier line
Offsets decreasing, an offset above E (in lines), or upper      BOUNDS
offset bits set
=============================================================== ==========

A header that cannot be decoded and a key above 0xFFFFFFFF end the query
with LIST_ORDER, because such a line holds no increasing list of 32-bit keys,
and so the status codes stay those of release 1.0. Keys inside one block
rise by construction, so within a line only the block boundaries are
checked. As for a plain list, a disorder that lies only in lines that a seek
skips is not seen. The two lines of a pair are compared with each other over
a plain list as well, whether or not they are adjacent, and the error address
is then that of the later line. With BLOCK_IDS = 4 the lane checks only the
blocks of a plain line that it compares, so a disorder elsewhere in a line
that it reads is seen only when the compare of a gallop pair fails, and the
address is then that of the pair's later line. The offsets of a list are
checked before any of its lines is read, so no line outside
``[off[k], off[k+1])`` is ever read.

4.12 Seek cost over packed lists
--------------------------------

A galloping seek over a packed list probes whole lines and tests each probed
line's last key, as a seek over a plain list does. Its cost counts the line
reads from the compare that left the target open up to the read that
delivers the block holding the key found. Let the iterator's last key K lie
in line L and the key found in line L + d, and let the gap g be the number
of IDs after K up to and including the key found.

For d = 0 the target lies at or below the last key of line L, which the lane
keeps, and a single read of line L delivers the block. For d of 1 or more
the seek gallops from line L. It reads lines L + 1 and L + 2 as a pair,
then L + 4 and L + 8, then L + 16 and L + 32, and so on, until a probed
line's last key reaches the target, and then searches between the last two
probes one line at a time. It reads at most ``2*ceil(log2(d)) + 2`` lines.

The plain bound for a gap of g IDs is ``2*max(0, ceil(log2(g/16))) + 2``
line reads. When every line of the list except its last holds at least 16
IDs, a packed seek costs no more than that bound:

* For d = 0 the cost is one read, and the plain bound is at least 2.
* For d of 1 or more, lines L + 1 to L + d - 1 are not the list's last, so
  they hold at least 16 IDs each, and the key found adds one more. Then
  ``g >= 16(d - 1) + 1``, so ``d <= ceil(g/16)``, and
  ``ceil(log2(d)) <= ceil(log2(ceil(g/16))) = max(0, ceil(log2(g/16)))``.
  The packed cost is therefore within the plain bound.

The encoder of section 4.10 gives every line except a list's last at least
16 IDs whenever none of the line's first 16 IDs follows the one before it by
more than 2^29, since one block of 16 IDs then fits. Over a list with larger
steps a line can hold as few as 14 IDs. The bound in lines still holds
there, but the comparison with the plain bound does not.

A seek that first reads the iterator's own line, which is the driver's
gallop to its lower bound, costs one read more, as over a plain list. The
bound covers seeks that find a key, and not those that reach the list's end.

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

STATUS bit 4+q is set while slot q is in any state but 0 (section 5.3).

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
is cleared only by reset. The words of a lane at or above LANES are unmapped.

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

CMPL_PROD advances when the write response of a completion record answers
OKAY, and IRQ_STATUS.COMPLETION is set with it. Counting from the rising edge
of ``clk`` that transfers that response as edge 0, a register read whose
address is accepted at edge 2 or later returns the new CMPL_PROD and
COMPLETION set, and an earlier read returns the old values. ``irq`` is
registered, and with COMPLETION enabled it is high from edge 4. STATUS.FATAL
and IRQ_STATUS.FATAL are set together in the same way from the response of
a failing record write. A bit that is set in the same cycle as a write of one
to it stays set. After a write to IRQ_STATUS or IRQ_ENABLE, ``irq`` follows
the OR of the enabled IRQ_STATUS bits from the edge after the one at which
the write's BVALID rises.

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
5     LIST_ORDER  A list read was not strictly increasing, or a packed line was malformed (section 4.11)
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
plan_addr is aligned. These are checks 6 to 8 and 14 to 16 and the ALIGN check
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
16    FORMAT       every relation's format is 0, or 1 with E below 2^34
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
Abort while Q_STATE reads 1             Held and taken when the query runs, so the query ends ABORTED. A descriptor refused for a plan fault ends DESC_FAULT
Error and abort in one cycle            The error decides the status
Two queries reading one cache line      Each gets the line; the order is free
Output ring full                        Only that query stalls; others run on
Completion ring full                    Records wait in order; running queries go on
Register writes during a query          Ring base and size registers must not change while ENABLE is set or a slot is busy; the effect otherwise is undefined
INVALIDATE while a slot is busy         Ignored
Abort or error with the ring full       The query completes without the host advancing OUT_CONS. Output that finds no ring space after the abort or error is dropped, and the completion record's count is the number of tuples completely written
Abort after the limit is reached        Status ABORTED while Q_STATE reads 2 or 3, and LIMIT from state 4 on, as section 4.7 gives. Output that finds no ring space after the abort is dropped, and the count is the number of tuples completely written
Write error and LIMIT                   Status WRITE_ERROR with the address of the first failing line, whether its response comes before or after the limit is reached, unless a host abort came first. Output that finds no ring space after the error is dropped
OUT_CONS write after the query ended    Kept while the slot is free and cleared when the next descriptor takes it. The next query never sees it
Ring full in a query holding all work   A query started later, or one whose own ring was full and is drained, still gets a context and completes, because one idle context is kept for each slot that holds none
Work of one chunk split between lanes   Not visible: every tuple is written exactly once, the count is exact, and the order of section 4.7 holds. A split's work starts only after the output unit has registered the split
List disorder at a split boundary       The query ends with LIST_ORDER, as it would without the split, because the receiving side also checks the ID just before its start
Abort or error while work is split      The query completes as any killed query does. Its open split requests are refused or withdrawn, work in transit between lanes is dropped, and the contexts reserved for it are freed
Split request refused                   Not visible. The work stays with the donor, and the dispatcher may ask again
Slot reused after a split of its query  Not visible. The slot is reused only when every unit is quiet for the old query, which covers every open split request and hand-over, and work carrying an old epoch is dropped
Host write to graph memory in a query   Not allowed. Reads of a changed line may return old or new data until the next INVALIDATE
======================================= =======================================
