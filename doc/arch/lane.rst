==========================
Tanager-WCOJ lane datasheet
==========================

1 Design
========

A lane runs CTX_PER_LANE depth-first leapfrog searches, one per context, and
interleaves them on one pipeline. Every step of a search is an operation: a
line read through the adjacency cache followed by one pass through the galloping
seek unit (tg_seek) or the block compare unit (tg_isect), or a local step that
reads no memory. A context has at most one operation in flight. The per-context
summary lives in flops, and the search stack lives in frame RAMs with one RAM
per depth, addressed by context.

Keys are unsigned 32-bit vertex IDs. Bounds that can exceed 0xFFFFFFFF are
carried with 33 bits. Positions are 40-bit element indices into a relation's
neighbor array. A block is an aligned group of BLOCK_IDS positions, so block
``P`` holds positions ``P*BLOCK_IDS`` to ``P*BLOCK_IDS + BLOCK_IDS - 1``. With
BLOCK_IDS = 16 a block is a whole 64-byte line. With BLOCK_IDS = 4 block ``P``
sits in line ``P / 4`` at slots ``4*(P mod 4)`` to ``4*(P mod 4) + 3``.

2 Common rules for tg_seek and tg_isect
=======================================

Both units are fixed-latency pipelines of three stages with no backpressure and
no state carried from one operation to the next. An operation presented with
``in_valid`` high at a rising edge leaves with ``out_valid`` high exactly three
cycles later, and a new operation can be presented at every edge. The output
fields are defined only in the cycle in which ``out_valid`` is high. Reset is
synchronous and active low, and ``out_valid`` is low during reset and in the
first three cycles after it.

The types are declared in the package ``tg_lane_pkg`` (file
``rtl/lane/tg_lane_pkg.sv``), which imports ``tg_pkg``. The derived widths are
listed below.

============ ============================ =================================
Name         Value                        Meaning
============ ============================ =================================
SLOT_W       log2(BLOCK_IDS)              Slot index inside a block
BLK_W        POS_W - SLOT_W               Block index
BLOCKS_LINE  16 / BLOCK_IDS               Blocks per 64-byte line
STEP_W       5                            Gallop step counter
============ ============================ =================================

Within a line, 32-bit ID ``s`` (slot ``s`` of the line, 0 to 15) is bits
``32*s+31 : 32*s`` of the 512-bit line, which is the little-endian image of
the 64 bytes. Every key compare is unsigned.

The valid positions of a block are the positions of the block that lie in the
range ``[lower, end_pos)``. The lower limit is ``from_pos`` where this section
says so and the block's first position otherwise. Keys at invalid positions
never take part in any output.

3 tg_seek
=========

3.1 Function
------------

tg_seek performs one step of a galloping search for the first position of a
list whose key is at or above a 33-bit target. The list is the positions
``[from_pos, end_pos)`` of one neighbor array, and its last block is
``L = (end_pos - 1) >> SLOT_W``. A step compares one block, or two blocks in a
paired probe, and answers with the position found, the end of the list, or the
blocks that the next step must read. The caller keeps the returned state and
presents it again with the lines that it read.

3.2 Ports
---------

The ports are listed below.

============= ====== ================ ============================================
Port          Dir    Type             Description
============= ====== ================ ============================================
clk           in     logic            Clock
rst_n         in     logic            Synchronous reset, active low
in_valid      in     logic            Operation present
in            in     seek_in_t        Search state, target and list range
line_a        in     logic [511:0]    Line holding block ``in.state.probe_a``
line_b        in     logic [511:0]    Line holding block ``in.state.probe_b``, used only when ``in.state.pair`` is set
out_valid     out    logic            Result present, three cycles after ``in_valid``
out           out    seek_out_t       Result
============= ====== ================ ============================================

The input structure ``seek_in_t`` holds the fields below.

================= ======== =====================================================
Field             Width    Description
================= ======== =====================================================
state.phase       2        SEEK_CHECK, SEEK_GALLOP or SEEK_BINARY
state.step        STEP_W   Gallop step j (SEEK_GALLOP)
state.origin      BLK_W    Origin block B0 of the gallop (SEEK_GALLOP)
state.lo          BLK_W    Highest block known to lie below the target (SEEK_BINARY)
state.span        BLK_W    Distance from lo to the lowest block known to reach the target (SEEK_BINARY)
state.probe_a     BLK_W    Block in line_a
state.probe_b     BLK_W    Block in line_b
state.pair        1        Two blocks are probed
target            33       Target key
from_pos          POS_W    Iterator position, the first position of the list that counts
end_pos           POS_W    End of the list, exclusive
================= ======== =====================================================

The output structure ``seek_out_t`` holds the fields below.

================= ============== ==============================================
Field             Width          Description
================= ============== ==============================================
result            2              SEEK_FOUND, SEEK_END or SEEK_NEXT
pos               POS_W          SEEK_FOUND: first position at or above the target. SEEK_END: end_pos
prior_valid       1              prior_key holds the key at ``pos - 1``
prior_key         32             Key at ``pos - 1`` when prior_valid is set
next              seek_state_t   SEEK_NEXT: state of the next step, with its probes
keys_a            16 x 32        The BLOCK_IDS keys of block probe_a
valid_a           BLOCK_IDS      Valid positions of block probe_a
ge_a              BLOCK_IDS      Valid positions of block probe_a whose key is at or above the target
================= ============== ==============================================

prior_valid is set only for SEEK_FOUND when the found position is not the
first valid position of its block. keys_a, valid_a and ge_a are given for every
phase, and the lane uses them to load a driver block. In SEEK_CHECK the lower
limit of block probe_a is from_pos. Every other probed block is counted from its
first position.

3.3 Preconditions
-----------------

The caller guarantees ``from_pos < end_pos`` and the state rules below. The
unit asserts that a found position is never below from_pos, so an iterator
never moves backward.

============= =================================================================
Phase         Rule
============= =================================================================
SEEK_CHECK    probe_a is the block of from_pos, pair is clear
SEEK_GALLOP   origin < L, probe_a = min(origin + 4^j, L), probe_b = min(origin + 2*4^j, L), pair = (origin + 4^j < L), and every key of the list up to the end of block ``origin + 4^j / 2`` (block origin for j = 0) lies below the target
SEEK_BINARY   span >= 2, lo + span <= L, probe_a = lo + floor(span/2), pair clear, every key up to the end of block lo lies below the target, and the first key of block lo + span is at or above it
============= =================================================================

3.4 Search sequence
-------------------

A seek normally starts in SEEK_CHECK on the iterator's own block, or directly in
SEEK_GALLOP with j = 0 when the caller has already compared the iterator's block
and found every key below the target. Each step resolves as below. The first
matching row applies.

============= ====================================================== =====================================================
Phase         Condition                                              Result
============= ====================================================== =====================================================
SEEK_CHECK    a valid key of probe_a reaches the target               FOUND at the first such position
SEEK_CHECK    probe_a = L                                             END
SEEK_CHECK    otherwise                                               NEXT: GALLOP j = 0 from origin probe_a
SEEK_GALLOP   a valid key of probe_a reaches the target               decide on X = probe_a, W = origin + 4^j / 2 (origin for j = 0)
SEEK_GALLOP   pair and a valid key of probe_b reaches the target      decide on X = probe_b, W = probe_a
SEEK_GALLOP   the last probe (probe_b if pair, else probe_a) is L     END
SEEK_GALLOP   otherwise                                               NEXT: GALLOP j + 1, same origin, probes per section 3.3
SEEK_BINARY   no valid key of probe_a reaches the target              narrow to lo' = probe_a, span' = span - floor(span/2)
SEEK_BINARY   the first key of probe_a reaches the target             narrow to lo' = lo, span' = floor(span/2)
SEEK_BINARY   otherwise                                               FOUND at the first position of probe_a at or above the target
============= ====================================================== =====================================================

Deciding on block X above the known-low block W works as follows. When the
first valid key of X is below the target, the result is FOUND inside X. When
``X - W = 1``, the result is FOUND at the first position of X. Otherwise the
result is NEXT in SEEK_BINARY with lo = W, span = X - W and probe_a =
W + floor(span/2).

Narrowing works as follows. When span' = 1, the result is FOUND at the first
position of block lo' + 1. Otherwise the result is NEXT in SEEK_BINARY with
lo', span' and probe_a = lo' + floor(span'/2).

A gallop therefore probes blocks 1 and 2 beyond the origin together, then 4
and 8, then 16 and 32, and so on, each clipped to the last block, and then
searches one block at a time. With BLOCK_IDS = 16, a search that starts in
SEEK_GALLOP at an iterator position q and ends with FOUND at position p reads
at most ``2*max(0, ceil(log2(g/16))) + 2`` lines for the gap ``g = p - q``.
The max(0, ...) form applies because the plain formula is negative for gaps
under 8 IDs. A search that starts in SEEK_CHECK reads one line more. A paired
step counts as two reads.

4 tg_isect
==========

4.1 Function
------------

tg_isect compares a block of BLOCK_IDS candidate keys with one block of a list,
all pairs at once. It reports which candidates appear in the list block, which
candidates are now settled against this list, and the smallest candidate that
is still open, which is the target of the next seek.

4.2 Ports
---------

The ports are listed below.

============= ====== ================ ============================================
Port          Dir    Type             Description
============= ====== ================ ============================================
clk           in     logic            Clock
rst_n         in     logic            Synchronous reset, active low
in_valid      in     logic            Operation present
in            in     isect_in_t       Candidates and list block
line          in     logic [511:0]    Line holding list block ``in.block``
out_valid     out    logic            Result present, three cycles after ``in_valid``
out           out    isect_out_t      Result
============= ====== ================ ============================================

The input structure ``isect_in_t`` holds the fields below.

============= ================ ==================================================
Field         Width            Description
============= ================ ==================================================
cand          BLOCK_IDS x 32   Candidate keys, slot 0 first
unres         BLOCK_IDS        Candidates still to be compared with this list
block         BLK_W            List block in ``line``
from_pos      POS_W            Lower limit of the valid list positions
end_pos       POS_W            End of the list, exclusive
============= ================ ==================================================

The output structure ``isect_out_t`` holds the fields below.

============= ====== ==========================================================
Field         Width  Description
============= ====== ==========================================================
match         B      ``unres[i]`` and cand[i] equals the key at a valid position
resolved      B      ``unres[i]`` and (list_end or cand[i] <= last_key)
next_valid    1      Some candidate is in unres and not resolved
next_key      32     cand[i] for the lowest such slot i
list_end      1      The block holds position ``end_pos - 1``
last_key      32     Key at the last valid position of the block
============= ====== ==========================================================

The valid positions are those of the block in ``[from_pos, end_pos)``. The
caller guarantees that there is at least one. The unit requires nothing of the
order of the candidates, but the lane always presents them in increasing key
order, so next_key is the smallest open candidate. A candidate outside unres
is reported as neither matched nor resolved.
